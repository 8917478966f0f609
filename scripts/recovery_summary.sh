#!/usr/bin/env bash
# Worst recovery time, error flag to restart of the last core, over the run logs
set -euo pipefail
dir=$1
budget=48

logs=$(find "$dir" -name '*.log' 2>/dev/null | sort)
if [ -z "$logs" ]; then
  echo "recovery: no run logs under $dir; run make top-test or make campaign first"
  exit 1
fi

# Each log line: recovery: test T seed S: N rollbacks, K over 48 cycles, worst W cycles, ...
grep -h '^recovery: test' $logs | awk -v budget="$budget" '
  / rollbacks, / {
    runs++
    for (i = 1; i <= NF; i++) if ($i == "worst") worst = $(i + 1) + 0
    rollbacks += $6
    if (worst > max) { max = worst; where = $0 }
  }
  /no rollback/ { quiet++ }
  END {
    if (runs == 0) { print "recovery: no rollback in any run log"; exit 1 }
    printf "recovery: %d tests with rollbacks (%d rollbacks), %d without\n", runs, rollbacks, quiet
    printf "recovery: worst %d cycles, target %d or fewer\n", max, budget
    print "recovery: worst case at " where
    exit (max <= budget) ? 0 : 1
  }'
