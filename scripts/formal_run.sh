#!/usr/bin/env bash
# Run one SymbiYosys task and report its verdict
set -u

unit=$1
task=$2
out=$(realpath -m "$3")
limit=${4:-900}

export TMPDIR=/tmp
rm -rf "$out"
mkdir -p "$out"

echo "formal $unit $task: running"
start=$(date +%s)
(cd formal && timeout "$limit" sby -f "$unit.sby" "$task" -d "$out/run") > "$out/sby.log" 2>&1
code=$?
seconds=$(( $(date +%s) - start ))

# Anything but PASS fails, an undecided or timed-out proof included
status=$(awk 'NR == 1 {print $1}' "$out/run/status" 2>/dev/null)
if [ "$code" -eq 124 ]; then
  status="TIMEOUT"
fi
echo "formal $unit $task: ${status:-ERROR} in $seconds s"
if [ "${status:-}" != "PASS" ] || [ "$code" -ne 0 ]; then
  grep -E "failed assertion|unreached cover|ERROR" "$out/sby.log" | head -5
  exit 1
fi
