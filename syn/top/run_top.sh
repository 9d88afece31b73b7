#!/usr/bin/env bash
# =============================================================================
# run_top.sh : bottom-up dl_top synthesis with flat timing
# =============================================================================
# Usage: syn/top/run_top.sh [reduced|slice|full] [work dir] [time limit in s]

set -euo pipefail

build=${1:-reduced}
work=${2:-build/syn}
limit=${3:-3600}
units="ingress ted interp mimo err grad foe cpr frame demap mon csr"

export TMPDIR=/tmp
mem_limit=$(( ${SYN_MEM_GB:-12} * 1024 * 1024 * 1024 ))
start=$(date +%s)
root=$(cd "$(dirname "$0")/../.." && pwd)
work=$(mkdir -p "$work" && cd "$work" && pwd)
top_work=$work/reports/asap7/dl_top/$build
mkdir -p "$top_work/stubs"
cd "$root"

case $build in
  reduced) defines="-D DL_REDUCED" ;;
  slice)   defines="-D DL_SLICE" ;;
  full)    defines="" ;;
  *)       echo "unknown build $build"; exit 1 ;;
esac

# -----------------------------------------------------------------------------
# Unit stubs and file list
# -----------------------------------------------------------------------------
# Every stub is the unit header with an empty body.
files=$(grep -v '^rtl/common/asap7/' rtl/dl_common.f)
files="$files $(cat rtl/*/*.f | grep '_pkg\.sv$' | sort -u)"
for unit in $units; do
  stub=$top_work/stubs/dl_$unit.sv
  awk -v name="dl_$unit" '$1 == "module" && $2 == name {keep = 1}
    keep {print} keep && /^\);/ {print "endmodule"; exit}' \
    "rtl/$unit/dl_$unit.sv" > "$stub"
  grep -q '^endmodule' "$stub" || { echo "no header found for dl_$unit"; exit 1; }
  files="$files $stub"
done
files="$files rtl/dl_top.sv"

# -----------------------------------------------------------------------------
# Glue synthesis
# -----------------------------------------------------------------------------
TOP_WORK=$top_work TOP_UNITS="$units" TOP_DEFINES="$defines" TOP_FILES="$files" \
  TOP_LIB_DIR=$FLOW_HOME/platforms/asap7/lib/NLDM \
  timeout "$limit" /usr/bin/time -v -o "$top_work/synth_time.txt" \
  prlimit --as="$mem_limit" nice -n 10 yosys -m slang -c "$root/syn/top/synth_top.tcl" \
  > "$top_work/synth.log" 2>&1 || { echo "dl_top glue synthesis failed, see $top_work/synth.log"; exit 1; }
cat "$top_work/synth_time.txt" >> "$top_work/synth.log"

# The front end names each unit after its instance, and the unit netlists
# carry the plain module name.
sed -i -E 's/^(\s*)\\(dl_[a-z]+)\$dl_top\.u_[a-z]+ /\1\2 /' "$top_work/dl_top_glue.v"

# -----------------------------------------------------------------------------
# Flat timing
# -----------------------------------------------------------------------------
netlists=$top_work/dl_top_glue.v
missing=""
for unit in $units; do
  netlist=$work/results/asap7/dl_$unit/$build/1_2_yosys.v
  if [ -f "$netlist" ]; then
    netlists="$netlists $netlist"
  else
    missing="$missing dl_$unit"
  fi
done
# A unit without a netlist is linked as a black box, so paths into and out
# of it are not timed and the run fails after its summary.
if [ -n "$missing" ]; then
  echo "dl_top $build no netlist for:$missing"
fi

lib_files=$(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/csr/config.mk" \
  WORK_HOME="$work" SYN_BUILD="$build" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
/usr/bin/time -v -o "$top_work/sta_time.txt" \
  env TOP_WORK=$top_work TOP_NETLISTS="$netlists" TOP_UNITS="$units" LIB_FILES="$lib_files" \
  SDC_FILE=$root/syn/top/constraints.sdc \
  timeout "$limit" prlimit --as="$mem_limit" nice -n 10 \
  sta -no_init -no_splash -exit "$root/syn/top/sta_top.tcl" \
  > "$top_work/sta.log" 2>&1 || { echo "dl_top flat timing failed, see $top_work/sta.log"; exit 1; }
cat "$top_work/sta_time.txt" >> "$top_work/sta.log"

# -----------------------------------------------------------------------------
# Summary line
# -----------------------------------------------------------------------------
glue=$(awk '$NF == "cells" && n == "" {n = $1} END {print n}' "$top_work/synth_stat.txt")
slack=$(awk '/^worst_slack_ps/ {print $2}' "$top_work/sta_summary.txt")
failing=$(awk '/^failing_endpoints/ {print $2}' "$top_work/sta_summary.txt")
inter=$(awk '/^inter_unit_slack_ps/ {print $2}' "$top_work/sta_summary.txt")
memory=$(awk -F': ' '/Maximum resident/ {printf "%.1f", $2 / 1048576}' "$top_work/sta_time.txt")

wall=$(( $(date +%s) - start ))

printf 'top      %-8s glue_cells %-6s slack_ps %-8s failing %-6s inter_unit_slack_ps %-8s sta_gb %-5s wall_s %-5s black_boxes%s\n' \
  "$build" "$glue" "$slack" "$failing" "$inter" "$memory" "$wall" "${missing:- none}" | tee "$top_work/summary.txt"

# A run with a black box or without any path between units has not timed
# the block and fails.
[ -z "$missing" ] || exit 1
if [ "$inter" = none ] || [ -z "$slack" ]; then
  echo "dl_top $build has no timed path between units, see $top_work/sta.log"
  exit 1
fi
