#!/usr/bin/env bash
# Run one Murphi model variant
#
# usage: run_model.sh NAME MODEL pass|"expected failure text"
#        [CONSTANT=VALUE | no-liveness | drop-cover="cover text"]...
set -euo pipefail

name=$1
model=$2
expect=$3
shift 3
build=${MODEL_BUILD:?MODEL_BUILD must name the build folder}

for tool in rumur cc; do
  if ! command -v "$tool" > /dev/null; then
    echo "$name: FAILED, $tool not found (install the Debian package rumur and a C compiler)"
    exit 1
  fi
done

# Write the variant
mkdir -p "$build"
source_file="$build/$name.m"
python3 "$(dirname "$0")/order_case.py" expand "$model" > "$source_file"
for setting in "$@"; do
  if [ "$setting" = no-liveness ]; then
    sed -i '/^liveness/,/;$/d' "$source_file"
    continue
  fi
  if [ "${setting%%=*}" = drop-cover ]; then
    cover=${setting#*=}
    if ! grep -qF "cover \"$cover\"" "$source_file"; then
      echo "$name: FAILED, model has no cover point \"$cover\""
      exit 1
    fi
    grep -vF "cover \"$cover\"" "$source_file" > "$source_file.tmp"
    mv "$source_file.tmp" "$source_file"
    continue
  fi
  constant=${setting%%=*}
  value=${setting#*=}
  if ! grep -q "^  $constant: [^;]*;" "$source_file"; then
    echo "$name: FAILED, model has no constant $constant"
    exit 1
  fi
  sed -i "s/^  $constant: [^;]*;/  $constant: $value;/" "$source_file"
done

# Generate and build the verifier; keep readable traces where a failure is expected
options=(--quiet --threads "${MODEL_THREADS:-4}")
if [ "$expect" = pass ]; then
  options+=(--scalarset-schedules off --pack-state off)
fi
echo "$name: generating verifier ($*)"
rumur "${options[@]}" "$source_file" --output "$build/$name.c"
cc -O2 -mcx16 -o "$build/$name" "$build/$name.c" -lpthread

# Run and judge
echo "$name: checking"
start=$(date +%s)
status=0
"$build/$name" > "$build/$name.log" 2>&1 || status=$?
seconds=$(( $(date +%s) - start ))
states=$(grep -oE '[0-9]+ states, [0-9]+ rules fired' "$build/$name.log" | tail -1 || true)
grep -E '^\s+cover ' "$build/$name.log" | sed "s/^\s*/$name:   /" || true
if [ "$expect" = pass ]; then
  if [ $status -eq 0 ] && grep -q 'No error found' "$build/$name.log"; then
    echo "$name: PASSED, $states, ${seconds} s"
    exit 0
  fi
  echo "$name: FAILED (exit $status), $states, ${seconds} s, see $build/$name.log"
  grep -E 'failed|violated|deadlock|error' "$build/$name.log" | head -5 | sed "s/^\s*/$name:   /"
  exit 1
fi
if [ $status -ne 0 ] && grep -qF "$expect" "$build/$name.log"; then
  echo "$name: PASSED, fails as expected on \"$expect\", $states, ${seconds} s"
  exit 0
fi
echo "$name: FAILED, expected a failure on \"$expect\" (exit $status), see $build/$name.log"
exit 1
