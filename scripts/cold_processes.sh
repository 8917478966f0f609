#!/usr/bin/env bash
# Cold processes of a Verilator model
set -euo pipefail
dir=$1
prefix=$2
classes="$dir/${prefix}_classes.mk"

# Find the files that hold coroutines and nothing else
cold=()
for file in "$dir/$prefix"*.cpp; do
  if awk '/^[A-Za-z].*\(.*\) \{$/ { count++; if ($1 != "VlCoroutine") other++ }
          END { exit !(count > 0 && other == 0) }' "$file"; then
    cold+=("$(basename "$file" .cpp)")
  fi
done
echo "cold: ${#cold[@]} files of $prefix hold only processes, compiled as slow code"

# Move them from the fast class list to the slow one
awk -v names="${cold[*]}" '
  BEGIN { count = split(names, list, " "); for (i = 1; i <= count; i++) move[list[i]] = 1 }
  !(($1 in move) && $2 == "\\") { print }
  END {
    print "VM_CLASSES_SLOW += \\"
    for (i = 1; i <= count; i++) print "  " list[i] " \\"
    print ""
  }' "$classes" > "$classes.new"
mv "$classes.new" "$classes"
