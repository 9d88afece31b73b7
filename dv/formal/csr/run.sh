#!/bin/bash
# =============================================================================
# run.sh : shadow commit proofs, one sby run per task
# =============================================================================
# Usage: run.sh [build folder] [task ...]   (default: every task)
set -e
cd "$(dirname "$0")"
out=${1:-../../../build/formal/csr}
shift || true
tasks=${*:-ctrl data seq start cover reach}
export TMPDIR=/tmp
mkdir -p "$out"
for task in $tasks; do
  sby -f -d "$out/$task" commit.sby "$task"
done
