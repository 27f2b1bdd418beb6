#!/usr/bin/env bash
# Check one Murphi model with Rumur
set -euo pipefail

if [ $# -lt 4 ]; then
  echo "usage: $0 BUILD_DIR NAME MODEL EXPECT [CONSTANT=VALUE ...]" >&2
  echo "EXPECT is pass, or the text of the property that must fail" >&2
  exit 2
fi
build=$1
name=$2
model=$3
expect=$4
shift 4

rumur=${RUMUR:-rumur}
cc=${PROTOCOL_CC:-gcc}
limit=${PROTOCOL_TIME_LIMIT:-300}
summary=$build/summary.txt
mkdir -p "$build"

result() {
  printf '%-28s %-8s %s\n' "$name" "$1" "$2" | tee -a "$summary"
}

if ! command -v "$rumur" > /dev/null; then
  result FAIL "rumur not found (apt-get install rumur)"
  exit 1
fi

# Set the constants of this run
cp "$model" "$build/$name.m"
for setting in "$@"; do
  constant=${setting%%=*}
  value=${setting#*=}
  sed -i -E "s/^(  $constant : )[^;]+;/\1$value;/" "$build/$name.m"
  if ! grep -q -E "^  $constant : $value;" "$build/$name.m"; then
    result FAIL "constant $constant not found in $model"
    exit 1
  fi
done

# Generate and compile the verifier
echo "protocol: $name: generating verifier ($*)"
"$rumur" --deadlock-detection stuck --threads 2 --output "$build/$name.c" "$build/$name.m"
"$cc" -std=c11 -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

# Run it, counting a time-out as a failure
echo "protocol: $name: checking"
start=$(date +%s%N)
status=0
timeout "$limit" "$build/$name" > "$build/$name.log" 2>&1 || status=$?
milliseconds=$((($(date +%s%N) - start) / 1000000))
states=$(grep -E -o '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -1 || true)
figures="${states:-no state count}, $(printf '%d.%03d' $((milliseconds / 1000)) $((milliseconds % 1000))) s"

if [ "$status" -eq 124 ]; then
  result FAIL "time-out after $limit s"
  exit 1
fi
if [ "$expect" = pass ]; then
  if [ "$status" -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    result PASS "$figures"
    exit 0
  fi
  grep -E 'failed|error' "$build/$name.log" | head -3
  result FAIL "$figures, see $build/$name.log"
  exit 1
fi
if [ "$status" -ne 0 ] && grep -q -F "$expect" "$build/$name.log"; then
  result PASS "fails as expected ($expect), $figures"
  exit 0
fi
result FAIL "expected to fail with \"$expect\", see $build/$name.log"
exit 1
