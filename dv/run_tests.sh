#!/usr/bin/env bash
# ============================================================================
# run_tests.sh : run the test list and print a summary
# ============================================================================
# Usage: run_tests.sh TESTS_LIST KNOWN_FAIL_LIST [NAME_PATTERN]
# A line of the test list: name file_list top_module seed [random-init=MODULE] [build=BUILD] [+plusargs...]
# BUILD is base, rollback, scrubber or full and sets the top's build parameters.
# A test passes when the simulator exits 0, prints a PASS line and no ERROR or FAIL line.

set -u
list=$1
known=$2
pattern=${3:-}
out=${BUILD:-build}/test
mkdir -p "$out"

run_one() {
  name=$1; file_list=$2; top=$3; seed=$4; shift 4
  extra="+TOP_DIR=${BUILD:-build}/top"
  for word in "$@"; do
    case $word in
      random-init=*) extra="$extra ${SIM_RANDOM_INIT}$seed ${SIM_RANDOM_INIT_MODULE} ${word#random-init=}" ;;
      build=base)     extra="$extra ${SIM_PARAM}ROLLBACK_EN=0 ${SIM_PARAM}SCRUBBER_EN=0" ;;
      build=rollback) extra="$extra ${SIM_PARAM}ROLLBACK_EN=1 ${SIM_PARAM}SCRUBBER_EN=0" ;;
      build=scrubber) extra="$extra ${SIM_PARAM}ROLLBACK_EN=0 ${SIM_PARAM}SCRUBBER_EN=1" ;;
      build=full)     extra="$extra ${SIM_PARAM}ROLLBACK_EN=1 ${SIM_PARAM}SCRUBBER_EN=1" ;;
      build=*)        echo "FAIL $name (unknown ${word})" > "$out/$name.result"; cat "$out/$name.result"; return ;;
      *) extra="$extra $word" ;;
    esac
  done
  log=$out/$name.log
  # shellcheck disable=SC2086
  timeout 900 $SIM_RUN -f "$file_list" --top "$top" --seed "$seed" $extra > "$log" 2>&1
  code=$?
  if [ $code -eq 0 ] && grep -qw PASS "$log" && ! grep -Eqw 'ERROR|FAIL|FATAL' "$log"; then
    echo "PASS $name" > "$out/$name.result"
  else
    echo "FAIL $name (exit $code, log $log)" > "$out/$name.result"
  fi
  cat "$out/$name.result"
}

rm -f "$out"/*.result
grep -Ev '^[[:space:]]*(#|$)' "$list" | while read -r line; do
  name=${line%% *}
  if [ -n "$pattern" ] && ! echo "$name" | grep -Eq "$pattern"; then continue; fi
  echo "$line"
done > "$out/selected.list"

if [ ! -s "$out/selected.list" ]; then
  echo "no test selected"
  echo "0 passed, 1 failed"
  exit 1
fi

# Run in parallel, one simulator per job
jobs=${JOBS:-2}
running=0
while read -r line; do
  # shellcheck disable=SC2086
  run_one $line &
  running=$((running + 1))
  if [ "$running" -ge "$jobs" ]; then wait -n; running=$((running - 1)); fi
done < "$out/selected.list"
wait

passed=0; failed=0; known_count=0
for result in "$out"/*.result; do
  name=$(basename "$result" .result)
  if grep -q '^PASS' "$result"; then
    passed=$((passed + 1))
  elif grep -Eq "^$name([[:space:]]|$)" "$known" 2>/dev/null; then
    known_count=$((known_count + 1))
    echo "known issue: $name ($(grep -E "^$name([[:space:]]|$)" "$known" | cut -d' ' -f2-))"
  else
    failed=$((failed + 1))
  fi
done
echo "known issues: $known_count"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
