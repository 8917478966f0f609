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
grep -h 'campaign: masked\|campaign: missed\|not allowed\|never saw\|no undetected upset' \
  "$dir"/shard_*.log || true

# Dead upsets by site kind
cat "$dir"/shard_*.log | awk '
  /^campaign: site / {
    site = $0
    sub(/^campaign: site +/, "", site)
    sub(/ +corrected .*/, "", site)
    if (match($0, /dead [0-9]+/)) {
      dead[site] += substr($0, RSTART + 5, RLENGTH - 5)
      if (!(site in order)) { order[site] = ++sites; names[sites] = site }
    }
  }
  END {
    for (n = 1; n <= sites; n++) {
      printf "campaign: dead %s %d\n", names[n], dead[names[n]]
    }
  }'

# Sum the outcomes
cat "$dir"/shard_*.log | awk -v target="$target" '
  /^campaign: total/ {
    total += $3; corrected += $5; rolled += $7; escalated += $9
    masked += $11; missed += $13; dead += $15
  }
  END {
    caught = corrected + rolled + escalated
    printf "campaign: %d injections, %d corrected, %d rolled back, %d escalated, %d masked, %d missed\n", total, corrected, rolled, escalated, masked, missed
    printf "campaign: %d more upsets were dead and not counted: a journal word freed or written again before any read of its row, a journal tag freed at the end of the cycle of the flip, a register or checkpoint slot written again or a checkpoint slot left by its word before any read, or a register not read within 2,000 cycles\n", dead
    if (total == 0) { print "campaign: no injection counted"; exit 1 }
    figure = 100.0 * caught / total
    printf "campaign: %.3f%% corrected, rolled back or escalated, target %s%%\n", figure, target
    exit (figure >= target) ? 0 : 1
  }' || fail=1
exit $fail
