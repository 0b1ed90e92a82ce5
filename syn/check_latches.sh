#!/usr/bin/env bash
# Fail on any latch other than the decoder clock gates', one per core.
set -euo pipefail
list=$1
count=$2
cores=${3:-1}
[ -f "$list" ] && [ -f "$count" ] || { echo "latch report missing"; exit 1; }
latches=$(grep -Eo '[0-9]+ objects' "$count" | grep -Eo '[0-9]+' || true)
[ -n "$latches" ] || { echo "latch count not found in $count"; exit 1; }
bad=$(grep -v '^\s*$' "$list" | grep -v 'u_clock_gate\.enable_latch$' || true)
if [ -n "$bad" ] || [ "$latches" -gt "$cores" ]; then
  echo "unintended latches ($latches in all):"; echo "$bad"; exit 1
fi
echo "latches: $latches, the decoder clock gates'"
