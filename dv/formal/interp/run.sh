#!/bin/bash
# =============================================================================
# run.sh : gearbox proofs, bounded data check and unbounded invariants
# =============================================================================
# Usage: run.sh [build folder] [task ...]   (tasks: prove seq plain bmc, default all)
set -e
cd "$(dirname "$0")"
out=${1:-../../../build/formal/interp}
shift || true
tasks=${*:-prove seq plain bmc}
export TMPDIR=/tmp
mkdir -p "$out"
for task in $tasks; do
  sby -f -d "$out/$task" interp.sby "$task"
done
