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

timing=$build/timing_slow.txt
[ -s "$timing" ] || { echo "synth: FAILED, missing $timing"; exit 1; }
wns=$(awk '/^worst slack/ {print $NF; exit}' "$timing")
[ -n "$wns" ] || { echo "synth: FAILED, no worst slack in $timing"; exit 1; }
echo "synth: worst setup slack at the slow corner ${wns} ns (report $timing)"
grep -E '^Startpoint|^Endpoint|slack \(' "$timing" | head -30 | sed 's/^/synth: /'
