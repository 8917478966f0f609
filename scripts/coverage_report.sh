#!/usr/bin/env bash
# Coverage figures of the RTL from merged Verilator data
set -euo pipefail
info=$1
data=$2
minimum=$3

# Count lines and branches of the rtl/ files; no line is excluded
awk '
  /^SF:/ { file = substr($0, 4); sub(/.*\/rtl\//, "rtl/", file); keep = file ~ /^rtl\/[^\/]*\.sv$/ }
  keep && /^DA:/ {
    split(substr($0, 4), part, ",")
    lines++; if (part[2] > 0) hit_lines++
    else missed[file] = missed[file] " " part[1]
  }
  keep && /^BRDA:/ {
    split(substr($0, 6), part, ",")
    branches++; if (part[4] != "-" && part[4] > 0) hit_branches++
  }
  END {
    if (lines == 0 || branches == 0) { print "coverage: no RTL lines or branches in the data"; exit 1 }
    for (name in missed) printf "coverage: not hit %s:%s\n", name, missed[name] > "/dev/stderr"
    printf "coverage: lines %d of %d (%.1f%%), branches %d of %d (%.1f%%)\n",
      hit_lines, lines, 100 * hit_lines / lines, hit_branches, branches, 100 * hit_branches / branches
    print 100 * hit_lines / lines, 100 * hit_branches / branches > "/dev/stdout"
  }' "$info" > "$info.summary" 2> "$info.missed"
head -1 "$info.summary"
read -r line_percent branch_percent < <(tail -1 "$info.summary")

# Every cover point of the test plan must be hit
points=$(grep -oE '\bcover_[a-z_]+' "$data" | sort -u || true)
status=0
for point in $points; do
  count=$(grep "$point" "$data" | awk '{sum += $NF} END {print sum + 0}')
  echo "coverage: cover point $point hit $count times"
  [ "$count" -gt 0 ] || status=1
done
[ -n "$points" ] || { echo "coverage: no cover points in the data"; status=1; }

awk -v line="$line_percent" -v branch="$branch_percent" -v minimum="$minimum" \
  'BEGIN { exit !(line >= minimum && branch >= minimum) }' || {
  echo "coverage: below $minimum% (missed lines in $info.missed)"; status=1; }
exit $status
