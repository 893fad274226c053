#!/usr/bin/env bash
# Run one SymbiYosys task and record its result
# usage: run_proof.sh NAME FOLDER:TASK
set -u
name=$1
folder=${2%%:*}
task=${2##*:}
root=$(cd "$(dirname "$0")/../.." && pwd)
out=$root/build/formal/$name
results=$root/build/results
log=$results/formal_$name.log
result=$results/formal_$name.result
limit=${FORMAL_TIMEOUT:-900}
mkdir -p "$results" "$root/build/formal"
rm -f "$result"

# Write the result and a log that says what kind of result it is
finish() {
  echo "$1" >"$result"
  {
    echo "formal_$name: $folder.sby task $task, $2"
    [ -f "$out.sby.log" ] && grep -E "summary:|DONE|Reached cover|Unreached|failed assertion|Status" "$out.sby.log"
  } >"$log"
  echo "[formal_$name] $1 ($2)"
  [ "$1" = "PASS" ]
}

for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    finish FAIL "tool $tool is missing"
    exit 1
  fi
done

sby_file=$root/dv/formal/$folder/$folder.sby
mode=$(sed -n "s/^$task: mode //p" "$sby_file" | head -n 1)
depth=$(sed -n "s/^$task: depth //p" "$sby_file" | head -n 1)
engine=$(sed -n "s/^$task: \(smtbmc .*\)$/\1/p" "$sby_file" | head -n 1)
if [ -z "$mode" ]; then
  finish FAIL "task $task not found in $folder.sby"
  exit 1
fi

echo "[formal_$name] running $folder.sby task $task ($mode, ${engine:-smtbmc}, depth ${depth:-default}, limit ${limit}s)"
start=$(date +%s)
cd "$root/dv/formal/$folder"
timeout "$limit" sby --smtbmc "$root/dv/formal/smtbmc.sh" -f -d "$out" "$folder.sby" "$task" >"$out.sby.log" 2>&1
rc=$?
seconds=$(($(date +%s) - start))
status=$(sed -n 's/.*DONE (\([A-Z]*\).*/\1/p' "$out.sby.log" | tail -n 1)

if [ $rc -eq 124 ]; then
  finish FAIL "undecided: time-out after ${seconds}s"
  exit 1
fi
case "$mode:$status" in
  prove:PASS) finish PASS "proved by k-induction at depth ${depth}, ${seconds}s" ;;
  bmc:PASS) finish PASS "bounded only: no counterexample in ${depth} steps, not a full proof, ${seconds}s" ;;
  cover:PASS) finish PASS "every cover point reached within ${depth} steps, ${seconds}s" ;;
  prove:UNKNOWN) finish FAIL "undecided: induction failed, ${seconds}s" ;;
  *) finish FAIL "sby status ${status:-none}, ${seconds}s" ;;
esac
