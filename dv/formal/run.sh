#!/usr/bin/env bash
set -uo pipefail
cd "$(dirname "$0")/../.."
work=build/formal
export TMPDIR=${TMPDIR:-/tmp}
limit=${RH_FORMAL_TIMEOUT:-600}

rm -rf "$work"
mkdir -p "$work"

# KIND OF A PROOF, from its options
kind() {
  local mode depth
  mode=$(awk '$1 == "mode" { print $2; exit }' "$1")
  depth=$(awk '$1 == "depth" { print $2; exit }' "$1")
  case "$mode" in
    prove) echo "induction" ;;
    bmc) echo "bounded depth ${depth:-20}" ;;
    *) echo "mode ${mode:-none}" ;;
  esac
}

# ONE SBY RUN in the given tree, printing PASS, FAIL or what else ended it
prove() {
  local tree=$1 name=$2 log=$3 status
  (cd "$tree/dv/formal" && timeout "$limit" sby -f "$name.sby" -d "$OLDPWD/$work/run/$log") \
    > "$work/$log.log" 2>&1
  status=$?
  if [ $status -eq 124 ]; then
    echo "TIMEOUT"
  elif grep -q "DONE (PASS, rc=0)" "$work/$log.log" && [ $status -eq 0 ]; then
    echo "PASS"
  elif grep -q "DONE (FAIL, rc=2)" "$work/$log.log" && [ $status -eq 2 ]; then
    echo "FAIL"
  else
    echo "ERROR rc=$status"
  fi
}

passed=0
failed=0
mkdir -p "$work/run"

# Proofs named on the command line (fifo table_retire ...), or every proof
if [ $# -gt 0 ]; then
  proofs=("$@")
else
  proofs=()
  for sby in dv/formal/*.sby; do
    proofs+=("$(basename "$sby" .sby)")
  done
fi

for name in "${proofs[@]}"; do
  sby=dv/formal/$name.sby
  if [ ! -f "$sby" ]; then
    failed=$((failed + 1))
    echo "proof  $name: no $sby: FAILED"
    continue
  fi
  what=$(kind "$sby")

  # PROOF on the unit as built
  result=$(prove . "$name" "$name")
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    echo "proof  $name: $what: pass"
  else
    failed=$((failed + 1))
    echo "proof  $name: $what: FAILED ($result, see $work/$name.log)"
  fi

  # PLANTED FAULT on a copy, which the proof must refute
  row=$(awk -F "\t" -v name="$name" '$1 == name' dv/formal/faults.tsv)
  if [ -z "$row" ] || [ "$(printf "%s\n" "$row" | wc -l)" -ne 1 ]; then
    failed=$((failed + 1))
    echo "fault  $name: no single row in dv/formal/faults.tsv: FAILED"
    continue
  fi
  IFS=$'\t' read -r _ file old new <<< "$row"
  copy=$work/fault/$name
  mkdir -p "$copy/dv"
  cp -r rtl include "$copy"/ 2> /dev/null || cp -r rtl "$copy"/
  cp -r dv/formal "$copy/dv/"
  found=$(OLD=$old awk '{ text = $0; sub(/^[ \t]+/, "", text) } text == ENVIRON["OLD"] { n++ }
    END { print n + 0 }' "$copy/$file")
  if [ "$found" -ne 1 ]; then
    failed=$((failed + 1))
    echo "fault  $name: $file has the old text $found times, not once: FAILED"
    continue
  fi
  OLD=$old NEW=$new awk '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == ENVIRON["OLD"] { match($0, /^[ \t]*/); $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"] }
    { print }' "$copy/$file" > "$copy/$file.fault" && mv "$copy/$file.fault" "$copy/$file"
  result=$(prove "$copy" "$name" "$name.fault")
  if [ "$result" = FAIL ]; then
    passed=$((passed + 1))
    echo "fault  $name: $what: caught"
  else
    failed=$((failed + 1))
    echo "fault  $name: $what: MISSED ($result, see $work/$name.fault.log)"
  fi
done

# CPU time of every tool run, from the shell's child times (minutes and seconds each)
times > "$work/times.txt"
tail -1 "$work/times.txt" | awk '{
  total = 0
  for (field = 1; field <= 2; field++) {
    split($field, part, "m")
    total += part[1] * 60 + part[2]
  }
  printf "cpu time %.0f s\n", total
}'
echo "$passed passed, $failed failed"
[ $failed -eq 0 ]
