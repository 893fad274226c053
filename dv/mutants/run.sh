#!/usr/bin/env bash
# Apply each mutant of the given units to a copy of the tree and run its catching test
# usage: run.sh [UNIT|ID...]   (default: every row of the table)
set -u
root=$(cd "$(dirname "$0")/../.." && pwd)
cd "$root"
table=dv/mutants/mutants.tsv
out=$root/build/mutants
jobs=${MUTANT_JOBS:-${JOBS:-$(nproc)}}
max_waived=2

units=("$@")
if [ ! -f "$table" ]; then
  echo "mutants: $table missing"
  exit 1
fi
mkdir -p "$out"
rm -f "$out/summary.tsv" "$out"/*.outcome

# Rows of the chosen units
rows=$out/rows.tsv
: >"$rows"
while IFS=$'\t' read -r id file line old new test; do
  case $id in '#'* | id | '') continue ;; esac
  unit=$(python3 dv/mutants/draw.py --unit-of "$file")
  [ ${#units[@]} -ne 0 ] || units=(every)
  for wanted in "${units[@]}"; do
    [ "$wanted" = every ] && wanted=$unit
    if [ "$unit" = "$wanted" ] || [ "$id" = "$wanted" ]; then
      printf '%s\t%s\t%s\t%s\t%s\t%s\t%s\n' "$id" "$unit" "$file" "$line" "$old" "$new" "$test" >>"$rows"
    fi
  done
done <"$table"
count=$(wc -l <"$rows")
echo "mutants: $count rows for ${units[*]}, $jobs at a time"

# Prove a mutant equivalent with eqy: the tree's own RTL is the gold design under gold/
# and the mutated copy the gate. Proofs run one at a time and each process is limited to
# 6 GB, because a layout run may hold half of the memory. A proof that stops on that limit,
# times out or cannot start counts as not run.
run_eqy() {
  local id=$1 tree=$2 name=$3
  local config=$root/dv/formal/eqy/$name.eqy
  local start=$SECONDS rc
  local tool
  for tool in eqy sby yosys yosys-smtbmc bitwuzla; do
    if ! command -v "$tool" >/dev/null 2>&1; then
      echo "$tool not found" >"$out/$id.log"
      echo eqy-missing
      return
    fi
  done
  if [ ! -f "$config" ]; then
    echo "$config missing" >"$out/$id.log"
    echo eqy-missing
    return
  fi
  (
    cd "$tree" &&
      ulimit -v $((6 * 1024 * 1024)) &&
      flock "$out/eqy.lock" timeout "${EQY_TIMEOUT:-900}" eqy -f -d eqy "$config"
  ) >"$out/$id.log" 2>&1
  rc=$?
  echo "eqy exit $rc after $((SECONDS - start)) s" >>"$out/$id.log"
  if [ $rc -eq 0 ] && grep -q 'DONE (PASS' "$out/$id.log"; then
    echo proved
  elif [ $rc -eq 124 ]; then
    echo eqy-timeout
  elif grep -q 'DONE (FAIL' "$out/$id.log"; then
    echo survived
  else
    echo eqy-error
  fi
}
export -f run_eqy
export root

# One mutant: copy, apply, build and run its test or its proof
run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local tree=$out/$id
  local outcome
  local start=$SECONDS
  if [[ $test == waived* ]]; then
    outcome=waived
  else
    rm -rf "$tree"
    mkdir -p "$tree"
    cp -r Makefile rtl dv scripts "$tree"/
    [ -d sw ] && cp -r sw "$tree"/
    if ! python3 dv/mutants/draw.py --apply "$tree/$file" "$line" "$old" "$new"; then
      outcome=stale
    elif [[ $test == eqy:* ]]; then
      mkdir -p "$tree/gold"
      cp -r rtl "$tree/gold/"
      outcome=$(run_eqy "$id" "$tree" "${test#eqy:}")
    else
      (cd "$tree" && VTEST_TIMEOUT=${VTEST_TIMEOUT:-300} make --no-print-directory "test-$test") \
        >"$out/$id.log" 2>&1
      local result
      result=$(cat "$tree/build/results/$test.result" 2>/dev/null || echo MISSING)
      # A run stopped by the wall-clock limit has not shown a failed check, so it is no kill.
      # The testbench's own cycle watchdog is a check, and so is a missed target.
      if [ "$result" = PASS ]; then
        outcome=survived
      elif grep -q '^TEST FAILED: build error' "$tree/build/results/$test.log" 2>/dev/null ||
          [ "$result" = MISSING ]; then
        outcome=build-error
      elif grep -q '^TEST FAILED: wall-clock time-out' "$tree/build/results/$test.log" 2>/dev/null; then
        outcome=time-out
      else
        outcome=killed
      fi
    fi
    rm -rf "$tree"
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$unit" "$outcome" "$test" >"$out/$id.outcome"
  local took="$((SECONDS - start)) s"
  case $outcome in
    killed) echo "[$id] killed by $test in $took ($file:$line)" ;;
    proved) echo "[$id] proved equivalent by eqy ($test) in $took ($file:$line)" ;;
    waived) echo "[$id] ${test}" ;;
    stale) echo "[$id] STALE: $file:$line no longer reads as in the table" ;;
    build-error) echo "[$id] NOT KILLED: build error, see build/mutants/$id.log ($file:$line)" ;;
    time-out) echo "[$id] NOT KILLED: wall-clock time-out of $test after $took ($file:$line)" ;;
    eqy-*) echo "[$id] NOT PROVED: $outcome after $took, see build/mutants/$id.log ($file:$line)" ;;
    *) echo "[$id] SURVIVED $test after $took ($file:$line: $old => $new)" ;;
  esac
}
export -f run_one
export out

# shellcheck disable=SC2016
tr '\t\n' '\0\0' <"$rows" | xargs -0 -n 7 -P "$jobs" bash -c 'run_one "$@"' _

# Summary in table order
killed=0
proved=0
survived=0
waived=0
other=0
while IFS=$'\t' read -r id _; do
  if [ ! -f "$out/$id.outcome" ]; then
    printf '%s\t-\tmissing\t-\n' "$id" >>"$out/summary.tsv"
    other=$((other + 1))
    continue
  fi
  outcome=$(cut -f3 "$out/$id.outcome")
  if [ "$outcome" = waived ] && [ $waived -ge $max_waived ]; then
    echo "mutants: $id is waived, but at most $max_waived rows may be"
    outcome=waived-over-limit
  fi
  printf '%s\t%s\t%s\t%s\n' "$id" "$(cut -f2 "$out/$id.outcome")" "$outcome" \
    "$(cut -f4 "$out/$id.outcome")" >>"$out/summary.tsv"
  case $outcome in
    killed) killed=$((killed + 1)) ;;
    proved)
      killed=$((killed + 1))
      proved=$((proved + 1))
      ;;
    survived) survived=$((survived + 1)) ;;
    waived) waived=$((waived + 1)) ;;
    *) other=$((other + 1)) ;;
  esac
done <"$rows"
touch "$out/summary.tsv"
echo "mutants: $killed killed, $survived survived, $other not run, not built or timed out, $waived waived ($proved of the killed proved by eqy)"
[ $survived -eq 0 ] && [ $other -eq 0 ]
