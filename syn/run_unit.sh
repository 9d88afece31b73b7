#!/usr/bin/env bash
# =============================================================================
# run_unit.sh : synthesize one unit and time it at WC
# =============================================================================
# Usage: syn/run_unit.sh <unit> [reduced|full] [work dir] [time limit in s]
# ABC_AREA=1 in the environment selects the faster area mapping script, and
# SYN_MEM_GB caps the address space of every process of the run (12 GB).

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
mem_limit=$(( ${SYN_MEM_GB:-12} * 1024 * 1024 * 1024 ))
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
rm -f "$report_dir/summary.txt"
status=0
# The timer and the memory sampler sit outside the time limit, so a run that
# is stopped still has its wall time and peak memory. The timer gives the
# largest single process it reaped, the sampler the sum over the process tree,
# and the larger of the two is recorded.
rm -f "$report_dir/synth_rss.txt"
"$root/syn/peak_rss.sh" "$report_dir/synth_rss.txt" \
  /usr/bin/time -v -o "$report_dir/synth_time.txt" timeout "$limit" \
  prlimit --as="$mem_limit" nice -n 10 "${flow[@]}" "$results_dir/1_2_yosys.v" \
  > "$report_dir/flow.log" 2>&1 || status=$?
elapsed=$(( $(date +%s) - start ))
timer_mb=$(awk -F': ' '/Maximum resident set size/ {print int($2 / 1024)}' \
  "$report_dir/synth_time.txt" 2>/dev/null || true)
sampled_mb=$(cat "$report_dir/synth_rss.txt" 2>/dev/null || true)
peak_mb=$(( ${timer_mb:-0} > ${sampled_mb:-0} ? ${timer_mb:-0} : ${sampled_mb:-0} ))
[ "$peak_mb" -gt 0 ] || peak_mb=""

# Wall time and peak memory close the log of every run, finished or not.
{
  echo "run_unit: wall time ${elapsed} s, peak memory ${peak_mb:-unknown} MB" \
    "(timer ${timer_mb:-unknown} MB, process tree ${sampled_mb:-unknown} MB), exit status $status"
  cat "$report_dir/synth_time.txt" 2>/dev/null || true
} >> "$report_dir/flow.log"
if [ "$status" -ne 0 ]; then
  echo "$unit $build synthesis failed or timed out after ${elapsed} s at ${peak_mb:-unknown} MB, see $report_dir/flow.log" \
    | tee "$report_dir/failed.txt"
  exit 1
fi
rm -f "$report_dir/failed.txt"

# -----------------------------------------------------------------------------
# Timing
# -----------------------------------------------------------------------------
lib_files=$("${flow[@]}" -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')
design=$("${flow[@]}" -s print-DESIGN_NAME | sed -n 's/^DESIGN_NAME: //p')
DESIGN_NAME=$design SYN_NETLIST=$results_dir/1_2_yosys.v SYN_REPORT_DIR=$report_dir \
  LIB_FILES="$lib_files" SDC_FILE=$root/syn/constraints.sdc \
  timeout 1800 /usr/bin/time -v -o "$report_dir/sta_time.txt" \
  prlimit --as="$mem_limit" nice -n 10 sta -no_init -no_splash -exit "$root/syn/sta.tcl" \
  > "$report_dir/sta.log" 2>&1
cat "$report_dir/sta_time.txt" >> "$report_dir/sta.log"

# -----------------------------------------------------------------------------
# Summary line
# -----------------------------------------------------------------------------
# A unit with kept submodules gives its total under the design hierarchy, and
# each module's own cells and area go to synth_breakdown.txt.
stat=$report_dir/synth_stat.txt
if grep -q '=== design hierarchy ===' "$stat"; then
  cells=$(awk '/=== design hierarchy ===/ {h = 1} h && $NF == "cells" && n == "" {n = $1} END {print n}' "$stat")
else
  cells=$(awk '$NF == "cells" && n == "" {n = $1} END {print n}' "$stat")
fi
awk '/^=== / {name = $2; if (name == "design") name = ""; next}
     name != "" && $NF == "cells" {printf "%-70s %9s %10s\n", name, $1, $2; name = ""}' \
  "$stat" > "$report_dir/synth_breakdown.txt"
slack=$(awk '/^worst_slack_ps/ {print $2}' "$report_dir/sta_summary.txt")
failing=$(awk '/^failing_endpoints/ {print $2}' "$report_dir/sta_summary.txt")
start_point=$(awk '/^Startpoint:/ {print $2; exit}' "$report_dir/sta_worst.rpt")
end_point=$(awk '/^Endpoint:/ {print $2; exit}' "$report_dir/sta_worst.rpt")
mocked=$(grep -c 'width:' "$report_dir/synth_mocked_memories.txt" 2>/dev/null || true)

printf '%-8s %-8s cells %-8s slack_ps %-8s failing %-6s mocked_mems %-3s synth_s %-6s peak_mb %-6s %s -> %s\n' \
  "$unit" "$build" "$cells" "$slack" "$failing" "${mocked:-0}" "$elapsed" "${peak_mb:-unknown}" \
  "$start_point" "$end_point" | tee "$report_dir/summary.txt"
