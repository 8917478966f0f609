#!/usr/bin/env bash
# Summarize the flow's synthesis reports and time the netlist
set -euo pipefail
build=$1
root=$(cd "$(dirname "$0")/.." && pwd)
reports=$build/reports/ihp-sg13g2/srr_top/base
results=$build/results/ihp-sg13g2/srr_top/base
stat=$reports/synth_stat.txt
odb=$results/1_synth.odb
sdc=$results/1_synth.sdc

for file in "$stat" "$odb" "$sdc"; do
  [ -s "$file" ] || { echo "synth: FAILED, missing $file"; exit 1; }
done

# Totals of the whole hierarchy follow the last "Count including submodules" header
totals=$(awk '/Count including submodules/ {n = NR} {line[NR] = $0} END {for (i = n; i <= NR; i++) print line[i]}' "$stat")
cells=$(echo "$totals" | awk '$3 == "cells" {print $1; exit}')
[ -n "$cells" ] || { echo "synth: FAILED, no cell count in $stat"; exit 1; }
flops=$(echo "$totals" | awk '$3 ~ /^sg13g2_(dfrbp|sdfbbp|dllr|dlh)/ {s += $1} END {print s + 0}')
macros=$(echo "$totals" | awk '$3 ~ /^RM_IHPSG13_/ {print $1, $3}')
gates=$(echo "$totals" | awk '$3 ~ /^sg13g2_lgcp/ {s += $1} END {print s + 0}')
[ -n "$macros" ] || { echo "synth: FAILED, no RAM macro in $stat"; exit 1; }
echo "synth: cells $cells, flops $flops, clock gates $gates"
echo "synth: RAM macros: $macros"

# Sum the local counts of every kept module into its unit, found by instance path
units=$(awk '
  /^=== / { path = $2; sub(/^[^$]*\$/, "", path); local = (path != "design"); next }
  local && $2 ~ /^[0-9.eE+-]+$/ && $3 ~ /^(sg13g2_|RM_IHPSG13_)/ {
    unit = "top and reset synchronizer"
    if (path ~ /^srr_top\.u_journal\.u_tags/) unit = "journal tag array"
    else if (path ~ /^srr_top\.u_journal/) unit = "journal pipeline and banks"
    else if (path ~ /^srr_top\.u_forward/) unit = "load forwarding"
    else if (path ~ /^srr_top\.u_drain/) unit = "drain engine"
    else if (path ~ /^srr_top\.u_mem_port/) unit = "memory port"
    else if (path ~ /^srr_top\.(g_port|u_lockstep_axi)/) unit = "core ports and lockstep mirror"
    else if (path ~ /^srr_top\.u_commit_if/) unit = "commit interface"
    else if (path ~ /^srr_top\.u_checkpoint/) unit = "register checkpoint"
    else if (path ~ /^srr_top\.u_sequencer/) unit = "recovery sequencer"
    else if (path ~ /^srr_top\.u_apb_regs/) unit = "APB registers"
    cells[unit] += $1
    if ($3 ~ /^sg13g2_(dfrbp|sdfbbp|dllr|dlh)/) flops[unit] += $1
    if ($3 ~ /^sg13g2_lgcp/) gates[unit] += $1
  }
  END { for (unit in cells) printf "%s|%d|%d|%d\n", unit, cells[unit], flops[unit], gates[unit] }
' "$stat" | sort -t'|' -k2,2 -n -r)
[ -n "$units" ] || { echo "synth: FAILED, no module sections in $stat"; exit 1; }
unit_cells=$(echo "$units" | awk -F'|' '{s += $2} END {print s}')
unit_flops=$(echo "$units" | awk -F'|' '{s += $3} END {print s}')
if [ "$unit_cells" != "$cells" ] || [ "$unit_flops" != "$flops" ]; then
  echo "synth: FAILED, units sum to $unit_cells cells and $unit_flops flops"
  exit 1
fi
echo "synth: cells and flops per unit"
printf 'synth:   %-32s %8s %7s %6s\n' unit cells flops gates
echo "$units" | awk -F'|' '{printf "synth:   %-32s %8d %7d %6d\n", $1, $2, $3, $4}'

timing=$build/timing_slow.txt
[ -s "$timing" ] || { echo "synth: FAILED, missing $timing"; exit 1; }
wns=$(awk '/^worst slack/ {print $NF; exit}' "$timing")
[ -n "$wns" ] || { echo "synth: FAILED, no worst slack in $timing"; exit 1; }
echo "synth: worst setup slack at the slow corner ${wns} ns (report $timing)"
grep -E '^Startpoint|^Endpoint|slack \(' "$timing" | head -30 | sed 's/^/synth: /'

# Print the worst path of each named group of timing.tcl
for group in open_tag_vp_hold tag_selftest_write tag_check_inflight; do
  slack=$(awk -v group="$group" '
    $0 == "timing: group " group { found = 1; next }
    found && /^timing: group/ { exit }
    found && /slack \(/ { print $1; exit }
  ' "$timing")
  [ -n "$slack" ] || { echo "synth: FAILED, no path of group $group in $timing"; exit 1; }
  echo "synth: worst setup slack of $group ${slack} ns"
  awk -v group="$group" '
    $0 == "timing: group " group { found = 1; next }
    found && /^(Startpoint|Endpoint)/ { print "synth:   " $0 }
    found && /slack \(/ { exit }
  ' "$timing"
done

# Fail on negative setup slack, since the clock is not relaxed to meet it
awk -v wns="$wns" 'BEGIN { exit !(wns < 0) }' && { echo "synth: FAILED, negative setup slack"; exit 1; }
exit 0
