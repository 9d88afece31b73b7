#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : synthesize one unit and time it at WC
# =============================================================================
# Usage: syn/run_unit.sh <unit> [reduced|full] [work dir] [time limit in s]
# ABC_AREA=1 in the environment selects the faster area mapping script.

set -euo pipefail

unit=$1
build=${2:-reduced}
work=${3:-build/syn}
limit=${4:-3600}

export TMPDIR=/tmp
root=$(cd "$(dirname "$0")/.." && pwd)
work=$(mkdir -p "$work" && cd "$work" && pwd)
config=$root/syn/$unit/config.mk
abc_area=${ABC_AREA:-0}
flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$config" WORK_HOME="$work" SYN_BUILD="$build"
      ABC_AREA="$abc_area")

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
report_dir=$work/reports/asap7/dl_$unit/$build
results_dir=$work/results/asap7/dl_$unit/$build
mkdir -p "$report_dir"

start=$(date +%s)
cd "$root"
if ! timeout "$limit" nice -n 10 "${flow[@]}" "$results_dir/1_2_yosys.v" \
       > "$report_dir/flow.log" 2>&1; then
  echo "$unit $build synthesis failed or timed out, see $report_dir/flow.log"
  exit 1
fi
elapsed=$(( $(date +%s) - start ))

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
lib_files=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
DESIGN_NAME=dl_$unit SYN_NETLIST=$results_dir/1_2_yosys.v SYN_REPORT_DIR=$report_dir \
  LIB_FILES="$lib_files" SDC_FILE=$root/syn/constraints.sdc \
  timeout 1800 nice -n 10 sta -no_init -no_splash -exit "$root/syn/sta.tcl" \
  > "$report_dir/sta.log" 2>&1

# -----------------------------------------------------------------------------
# Summary line
# -----------------------------------------------------------------------------
cells=$(awk '$NF == "cells" && n == "" {n = $1} END {print n}' "$report_dir/synth_stat.txt")
slack=$(awk '/^worst_slack_ps/ {print $2}' "$report_dir/sta_summary.txt")
failing=$(awk '/^failing_endpoints/ {print $2}' "$report_dir/sta_summary.txt")
start_point=$(awk '/^Startpoint:/ {print $2; exit}' "$report_dir/sta_worst.rpt")
end_point=$(awk '/^Endpoint:/ {print $2; exit}' "$report_dir/sta_worst.rpt")
mocked=$(grep -c 'width:' "$report_dir/synth_mocked_memories.txt" 2>/dev/null || true)

printf '%-8s %-8s cells %-8s slack_ps %-8s failing %-6s mocked_mems %-3s synth_s %-6s %s -> %s\n' \
  "$unit" "$build" "$cells" "$slack" "$failing" "${mocked:-0}" "$elapsed" \
  "$start_point" "$end_point" | tee "$report_dir/summary.txt"
