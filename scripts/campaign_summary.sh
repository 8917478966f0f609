#!/usr/bin/env bash
# Upset campaign summary over the shard logs
set -euo pipefail
dir=$1
shards=$2
target=$3

# Every shard must have run to its closing lines
fail=0
for shard in $(seq 1 "$shards"); do
  log=$dir/shard_$shard.log
  if ! grep -q '^campaign: total' "$log" 2>/dev/null; then
    echo "campaign: shard $shard has no total line (crash or time-out), see $log"
    fail=1
  fi
  if ! grep -q '^1 passed, 0 failed$' "$log" 2>/dev/null; then
    echo "campaign: shard $shard failed, see $log"
    fail=1
  fi
done

# Print every masked or missed injection, and every outcome the specification does not allow
grep -h 'campaign: masked\|campaign: missed\|not allowed' "$dir"/shard_*.log || true

# Sum the outcomes
cat "$dir"/shard_*.log | awk -v target="$target" '
  /^campaign: total/ {
    total += $4; corrected += $6; rolled += $8; escalated += $10
    masked += $12; missed += $14; dead += $16
  }
  /^campaign: site/ {
    site = $3 " " $4
    for (i = 5; i <= NF; i++) {
      if ($i ~ /^[0-9]+,$/) { key = site ":" $(i-1); sub(",", "", $i); sites[key] += $i }
    }
  }
  END {
    caught = corrected + rolled + escalated
    printf "campaign: %d injections, %d corrected, %d rolled back, %d escalated, %d masked, %d missed\n", total, corrected, rolled, escalated, masked, missed
    printf "campaign: %d more upsets hit registers that were written again before any read (dead, not counted)\n", dead
    if (total == 0) { print "campaign: no injection counted"; exit 1 }
    figure = 100.0 * caught / total
    printf "campaign: %.3f%% corrected, rolled back or escalated, target %s%%\n", figure, target
    exit (figure >= target) ? 0 : 1
  }' || fail=1
exit $fail
