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

# An injection during whose window the reference model counted an error is a miss, whatever
# the block did afterwards
for shard in $(seq 1 "$shards"); do
  awk -v shard="$shard" '
    /ERROR: srr_ref_model/ { seen = 1; next }
    /campaign: (corrected|rolled back|escalated|masked) #/ {
      if (seen) { print "campaign: missed (reference model error before its outcome), shard " shard ": " $0 }
      seen = 0
    }' "$dir/shard_$shard.log" 2>/dev/null
done > "$dir/late_misses.txt"
cat "$dir/late_misses.txt"
late=$(wc -l < "$dir/late_misses.txt")

# Sum the outcomes
cat "$dir"/shard_*.log | awk -v target="$target" -v late="$late" '
  /^campaign: total/ {
    total += $3; corrected += $5; rolled += $7; escalated += $9
    masked += $11; missed += $13; dead += $15
  }
  END {
    caught = corrected + rolled + escalated - late
    missed += late
    printf "campaign: %d injections, %d corrected, %d rolled back, %d escalated, %d masked, %d missed (%d of them classed above, after the model saw wrong data)\n", total, corrected, rolled, escalated, masked, missed, late
    printf "campaign: %d more upsets hit a register or checkpoint slot that was written again before any read, or a register not read within 2,000 cycles (dead, not counted)\n", dead
    if (total == 0) { print "campaign: no injection counted"; exit 1 }
    figure = 100.0 * caught / total
    printf "campaign: %.3f%% corrected, rolled back or escalated, target %s%%\n", figure, target
    exit (figure >= target) ? 0 : 1
  }' || fail=1
exit $fail
