#!/usr/bin/env bash
# make mutants: every row of dv/mutants/mutants.tsv marked for CI, or the rows named
# (run.sh M32 M35), one build per bench for all of its rows (see run.py)
set -euo pipefail
cd "$(dirname "$0")/../.."
exec python3 dv/mutants/run.py "$@"
