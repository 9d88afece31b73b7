#!/usr/bin/env bash
# =============================================================================
# peak_rss.sh : run a command and record the peak RSS of its process tree
# =============================================================================
# Usage: syn/peak_rss.sh <file for the peak in MB> <command> [arguments]

set -uo pipefail

out=$1
shift

"$@" &
child=$!

# The resident sizes of all processes below the command are summed every two
# seconds, because the timer counts only the processes reaped before it
# returns and misses a run that is stopped. The file is rewritten on every
# sample, so it holds the peak so far even if this script is killed.
peak_kb=0
while kill -0 "$child" 2>/dev/null; do
  total_kb=$(ps -e -o pid=,ppid=,rss= | awk -v root="$child" '
    { parent[$1] = $2; rss[$1] = $3 }
    END {
      for (pid in parent) {
        p = pid
        while (p != "" && p != root && p > 1) p = parent[p]
        if (p == root) sum += rss[pid]
      }
      print sum + 0
    }')
  if (( total_kb > peak_kb )); then
    peak_kb=$total_kb
    echo "$(( peak_kb / 1024 ))" > "$out"
  fi
  sleep 2
done

wait "$child"
status=$?
echo "$(( peak_kb / 1024 ))" > "$out"
exit $status
