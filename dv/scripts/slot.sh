#!/usr/bin/env bash
# slot.sh NAME COMMAND...: runs COMMAND in one job slot of the FIFO named by RH_JOB_SLOTS (see
# .ci/run and dv/scripts/run_tests.py), so that lint, elaboration, the coverage report and the
# formal checks share one slot per core with the benches' builds and runs, and records its
# wall-clock and CPU seconds in build/sim/times.txt as "NAME step wall cpu", as the test runner
# does for its steps. Without RH_JOB_SLOTS the command just runs, and is still timed.
name=$1
shift
if [ -n "${RH_JOB_SLOTS:-}" ]; then
  exec 9<>"$RH_JOB_SLOTS"
  IFS= read -r -n 1 -u 9 token
fi
mkdir -p build/sim
record=$(mktemp "${TMPDIR:-/tmp}/slot_time.XXXXXX")
if [ -x /usr/bin/time ]; then
  /usr/bin/time -f "%e %U %S" -o "$record" "$@"
else
  "$@"
fi
status=$?
if [ -s "$record" ]; then
  read -r wall user system < <(tail -n 1 "$record")
  awk -v n="${name%% *}" -v s="${name#* }" -v w="$wall" -v u="$user" -v y="$system" \
    'BEGIN { printf "%s %s %.1f %.1f\n", n, s, w, u + y }' >> build/sim/times.txt
fi
rm -f "$record"
[ -n "${RH_JOB_SLOTS:-}" ] && printf '%s' "${token:-+}" >&9
exit $status
