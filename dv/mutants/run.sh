#!/usr/bin/env bash
set -euo pipefail
cd "$(dirname "$0")/../.."
work=build/mutants

export RH_RUNTIME_DIR=$PWD/$work/runtime

# ONE ROW, given as its line of the table
if [ "${1:-}" = "--row" ]; then
  IFS=$'\t' read -r id unit class file line operator old new test ci note <<< "$2"
  copy=$work/$id
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r rtl dv "$copy"/
  # The old text is looked for at the row's line, else at its nearest line in the file
  at=$(OLD=$old awk -v number="$line" '
    { text = $0; sub(/^[ \t]+/, "", text) }
    text == ENVIRON["OLD"] {
      distance = NR > number ? NR - number : number - NR
      if (best == "" || distance < best) { best = distance; found = NR }
    }
    END { print found }' "$copy/$file")
  if [ -z "$at" ]; then
    echo "gone     $id $file:$line no longer reads as the old text"
    exit 1
  fi
  [ "$at" = "$line" ] || echo "moved    $id $file:$line is now line $at" >&2
  NEW=$new awk -v number="$at" '
    NR == number {
      match($0, /^[ \t]*/)
      $0 = substr($0, 1, RLENGTH) ENVIRON["NEW"]
    }
    { print }' "$copy/$file" > "$copy/$file.mutant"
  mv "$copy/$file.mutant" "$copy/$file"

  # The top-level bench compiles in less than half the time without C++ optimization, which
  # outweighs its slower single run. A unit bench keeps it, because its runs are the longer part.
  if [ "${test%%.*}" = top ]; then
    export RH_CXX_OPT=${RH_CXX_OPT:--O0}
  fi
  RH_BUILD_DIR=build python3 "$copy/dv/scripts/run_tests.py" --timeout 600 "$test" > "$copy/run.log" || true
  result=$(grep -E "^(PASS|FAIL|KNOWN) ($test|${test%%.*}\.build)" "$copy/run.log" || true)
  case "$result" in
    "FAIL $test: exit"*) echo "killed   $id by $test" ;;
    "PASS $test"*) echo "survived $id: $test passes with the mutant"; exit 1 ;;
    *) echo "survived $id: no kill from $test (${result:-no result})"; exit 1 ;;
  esac
  exit 0
fi

# ALL ROWS IN CI, or the ids given, sharing one set of job slots (see run_tests.py)
ids=" $* "
if [ -z "${RH_JOB_SLOTS:-}" ]; then
  RH_JOB_SLOTS=$(mktemp -u "${TMPDIR:-/tmp}/mutant_slots.XXXXXX")
  mkfifo "$RH_JOB_SLOTS"
  trap 'rm -f "$RH_JOB_SLOTS"' EXIT
  exec 3<>"$RH_JOB_SLOTS"
  printf "%$(nproc)s" "" | tr " " "+" >&3
  export RH_JOB_SLOTS
fi
mkdir -p "$work"
status=0
awk -F "\t" -v ids="$ids" '
  /^#/ || $1 == "id" { next }
  ids != "  " { if (index(ids, " " $1 " ")) print; next }
  $11 ~ /^waived/ { print $1 " " $11 > "/dev/stderr"; next }
  $10 != "yes" { print $1 " not run: unit " $2 " is not in CI" > "/dev/stderr"; next }
  { print }' dv/mutants/mutants.tsv |
  xargs -d "\n" -P 0 -n 1 dv/mutants/run.sh --row |
  tee "$work/results.txt" || status=1
killed=$(grep -c "^killed" "$work/results.txt" || true)
echo "$killed killed, $(($(wc -l < "$work/results.txt") - killed)) not killed"
exit $status
