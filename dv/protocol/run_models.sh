#!/usr/bin/env bash
# Model-check the protocol models at their small sizes, then check that each
# planted model fault is found, so a passing model is not a vacuous one.
set -euo pipefail
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/model
mkdir -p "$out"
command -v rumur >/dev/null || { echo "model: rumur not found (Debian package rumur)"; exit 1; }

check() {
  local name=$1 source=$2 expect=$3
  rumur --deadlock-detection stuck "$source" --output "$out/$name.c" >"$out/$name.rumur.log" 2>&1
  gcc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  timeout 300 "$out/$name" >"$out/$name.log" 2>&1 || true
  local states
  states=$(grep -Eo '[0-9]+ states, [0-9]+ rules fired' "$out/$name.log" | tail -1 || true)
  if [[ $expect == pass ]] && grep -q "No error found" "$out/$name.log"; then
    echo "PASS $name ($states)"
  elif [[ $expect == fail ]] && grep -q "error(s) found" "$out/$name.log"; then
    echo "PASS $name finds its planted fault: $(grep -Eo '(Assertion failed.*|invariant.*failed|deadlock)' "$out/$name.log" | head -1 | sed 's#.*: ##')"
  else
    echo "FAIL $name (expected $expect, see build/model/$name.log)"
    return 1
  fi
}

variant() {
  local source=$1 name=$2
  shift 2
  python3 - "$source" "$out/$name.m" "$@" <<'PY'
import sys
text = open(sys.argv[1]).read()
pairs = sys.argv[3:]
for old, new in zip(pairs[0::2], pairs[1::2]):
    if old not in text:
        sys.exit(f"variant: text not found: {old!r}")
    text = text.replace(old, new)
open(sys.argv[2], "w").write(text)
PY
}

status=0
ring=$root/dv/protocol/ring_ownership.m
for descs in 1 2 3; do
  variant "$ring" ring_descs$descs "DESCS : 2;" "DESCS : $descs;"
  check ring_descs$descs "$out/ring_descs$descs.m" pass || status=1
done

# Planted faults
variant "$ring" ring_fault_prefetch_compare "DESCS : 2;" "DESCS : 1;" \
  "    if s < slot_count & slots[s].desc = d then return true; endif;" "" \
  "    if reads[r].busy & !reads[r].discard & reads[r].desc = d then return true; endif;" ""
check ring_fault_prefetch_compare "$out/ring_fault_prefetch_compare.m" fail || status=1
variant "$ring" ring_fault_doorbell_race "      stalled := false;
    else" "      stalled := true;
    else"
check ring_fault_doorbell_race "$out/ring_fault_doorbell_race.m" fail || status=1
variant "$ring" ring_fault_reset_reads \
  "    if reads[r].busy then reads[r].discard := true; endif;" "" \
  "  reset_busy & reads_in_flight() = 0 & !data_pending &" "  reset_busy & !data_pending &"
check ring_fault_reset_reads "$out/ring_fault_reset_reads.m" fail || status=1
variant "$ring" ring_fault_running_compare \
  "  if running.valid & running.desc = d then return true; endif;" "" \
  "  if status_flight.valid & status_flight.desc = d then return true; endif;" ""
check ring_fault_running_compare "$out/ring_fault_running_compare.m" fail || status=1
variant "$ring" ring_fault_reset_keeps_enable "  enabled := false;" ""
check ring_fault_reset_keeps_enable "$out/ring_fault_reset_keeps_enable.m" fail || status=1

re=$root/dv/protocol/reassembly.m
check reassembly "$re" pass || status=1
variant "$re" reassembly_fault_last_slot "(st = 0 | (held(st) < cap() & free_slots() > 1))" "(st = 0 | (held(st) < cap() & free_slots() > 0))"
check reassembly_fault_last_slot "$out/reassembly_fault_last_slot.m" fail || status=1
variant "$re" reassembly_fault_discard_leak "      if slots[s].discard then release(s); endif;" ""
check reassembly_fault_discard_leak "$out/reassembly_fault_discard_leak.m" fail || status=1
variant "$re" reassembly_fault_id_order "    s := id_fifo[id][0];" "    s := id_fifo[id][id_count[id]-1];"
check reassembly_fault_id_order "$out/reassembly_fault_id_order.m" fail || status=1

for extra in "$root"/dv/protocol/*.m; do
  [[ $extra == "$ring" || $extra == "$re" ]] && continue
  name=$(basename "$extra" .m)
  check "$name" "$extra" pass || status=1
done
exit $status
