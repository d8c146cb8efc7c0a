#!/usr/bin/env bash
# Runs a command in one job slot of the FIFO named by RH_JOB_SLOTS (see .ci/run and
# dv/scripts/run_tests.py), so that lint, elaboration, the coverage report and the formal
# checks share one slot per core with the benches' builds and runs. Without RH_JOB_SLOTS the
# command just runs.
if [ -z "${RH_JOB_SLOTS:-}" ]; then
  exec "$@"
fi
exec 9<>"$RH_JOB_SLOTS"
IFS= read -r -n 1 -u 9 token
"$@"
status=$?
printf '%s' "${token:-+}" >&9
exit $status
