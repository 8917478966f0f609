#!/usr/bin/env bash
# Elaboration check of the whole design with Yosys
set -euo pipefail
out=$1
depth=$2
root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "$out"
log="$out/elab_$depth.log"

echo "elab: reading srr_top with JournalDepth=$depth"
files=$(sed -e 's/#.*//' -e '/^\s*$/d' "$root/rtl/srr.f" | sed "s|^|$root/|" | tr '\n' ' ')
TMPDIR=/tmp yosys -q -l "$log" -p "
  read_slang -G JournalDepth=$depth --top srr_top $files
  hierarchy -check -top srr_top
  proc
  flatten
  opt_clean
  tee -o $out/latches_$depth.txt select -list t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$_DLATCH*
  check -assert
" || { echo "elab: FAILED (see $log)"; grep -iE 'error|warning' "$log" | head -40; exit 1; }

if grep -q . "$out/latches_$depth.txt"; then
  echo "elab: FAILED, latches inferred:"
  cat "$out/latches_$depth.txt"
  exit 1
fi
echo "elab: JournalDepth=$depth clean (no latch, loop, undriven or multiply driven net)"
