#!/usr/bin/env bash
# Fail on any latch other than the decoder clock gate's.
set -euo pipefail
list=$1
[ -f "$list" ] || { echo "latch list $list missing"; exit 1; }
bad=$(grep -v '^\s*$' "$list" | grep -v 'u_dec_clock_gate' || true)
if [ -n "$bad" ]; then
  echo "unintended latches:"; echo "$bad"; exit 1
fi
echo "latches: only the decoder clock gate"
