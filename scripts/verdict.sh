#!/usr/bin/env bash
# Test verdicts and the known-failure rule
# usage: verdict.sh --log LOG STATUS   prints PASS, MISS SOURCES or FAIL for one finished run
#        verdict.sh NAME...            prints each failure, known failure and note, then the counts,
#                                      and fails when a test failed
set -u
root=$(cd "$(dirname "$0")/.." && pwd)
results=$root/build/results
known=$root/dv/known_failures.txt

# Classify one run from its log and exit status. A missed target counts only in a run that ended
# on its own verdict with the exit status of $fatal (1), with no error line anywhere in its log.
run_result() {
  local log=$1
  local status=$2
  local last
  local sources
  [ -f "$log" ] || { echo "FAIL no log"; return; }
  last=$(grep -E '^(TEST PASSED|TEST FAILED|TEST MISSED TARGET)' "$log" | tail -n 1)
  if [ "$status" -eq 0 ] && [ "$last" = "TEST PASSED" ]; then
    echo PASS
    return
  fi
  sources=$(missed_sources "$log")
  if [ "$status" -eq 1 ] && [[ $last == "TEST MISSED TARGET"* ]] && [ -n "$sources" ] &&
      ! grep -qw ERROR "$log" && ! grep -v 'Verilog \$stop$' "$log" | grep -q '%Error'; then
    echo "MISS $sources"
  else
    echo FAIL
  fi
}

# Sources of every TARGET MISSED line of a log, sorted, joined by commas
missed_sources() {
  sed -n 's/.*TARGET MISSED \[\([^]]*\)\].*/\1/p' "$1" | sort -u | paste -sd, -
}

# Sources listed for a test: "-" when it is not listed, "?" when its line does not parse
listed_sources() {
  local name=$1
  local line
  [ -f "$known" ] || { echo -; return; }
  line=$(grep -E "^$name([[:space:]]|$)" "$known" | head -n 1)
  if [ -z "$line" ]; then
    echo -
  elif [[ $line =~ ^[^[:space:]]+[[:space:]]+([a-z0-9_]+(,[a-z0-9_]+)*)[[:space:]]+[^[:space:]] ]]; then
    echo "${BASH_REMATCH[1]}"
  else
    echo "?"
  fi
}

# Count and report one failure
fail() {
  failed=$((failed + 1))
  echo "FAILED: $1 ($2)"
}

# Apply the rule to one test: a listed test is a known failure only when it missed targets and
# every missed source is one of its listed sources
test_verdict() {
  local name=$1
  local result
  local listed
  local run
  local source
  result=$(cat "$results/$name.result" 2>/dev/null || echo MISSING)
  listed=$(listed_sources "$name")
  if [ "$result" = PASS ]; then
    passed=$((passed + 1))
    [ "$listed" = - ] || echo "note: $name passes but is listed as a known failure"
    return
  fi
  if [ "$listed" = - ]; then
    fail "$name" "$result"
    return
  fi
  if [ "$listed" = "?" ]; then
    fail "$name" "$result, and its line in dv/known_failures.txt does not parse"
    return
  fi
  if [ "$result" != MISS ]; then
    fail "$name" "$result, not only a missed target"
    return
  fi
  run=$(run_result "$results/$name.log" 1)
  if [ "$run" = "FAIL no log" ]; then
    fail "$name" "MISS, but its log is missing"
    return
  fi
  if [[ $run != "MISS "* ]]; then
    fail "$name" "MISS, but its log shows more than a missed target"
    return
  fi
  for source in $(tr ',' ' ' <<<"${run#MISS }"); do
    if [[ ",$listed," != *",$source,"* ]]; then
      fail "$name" "MISS of $source, which is not listed"
      return
    fi
  done
  known_count=$((known_count + 1))
  echo "known failure: $name (missed ${run#MISS })"
}

if [ "${1:-}" = --log ]; then
  [ $# -eq 3 ] || { echo "usage: verdict.sh --log LOG STATUS" >&2; exit 2; }
  run_result "$2" "$3"
  exit 0
fi

# Judge every test, then give the counts
passed=0
known_count=0
failed=0
[ $# -ne 0 ] || fail "verdict.sh" "no test named"
for name in "$@"; do
  test_verdict "$name"
done
echo "$known_count known failures (listed in dv/known_failures.txt)"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
