#!/usr/bin/env bash
# Run the top-level tests on both builds
set -uo pipefail

build_dir=$1
seed=$2
shift 2
known=dv/tests/known_failures.txt
passed=0
failed=0
expected=0

# Run both builds at once, one process each, so that table RAM carries over from test
# to test
for build in large small; do
  echo "test-top: $build build, $# tests, seed $seed"
  timeout 5400 "$build_dir/$build/Vthr_top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    --seed "$seed" "$@" > "$build_dir/$build.log" 2>&1 &
done
wait

for build in large small; do
  log=$build_dir/$build.log
  grep -E "^(PASS|FAIL|(large|small) )" "$log" | sed 's/^/test-top:   /'

  for test in "$@"; do
    status=$(grep -E "^(PASS|FAIL) $build $test " "$log" | tail -1 | cut -d' ' -f1)
    reason=$(awk -v build="$build" -v test="$test" \
      '$1 == build && $2 == test { $1 = ""; $2 = ""; sub(/^ +/, ""); print; exit }' "$known")

    # Judge each result against the known-failure list
    if [ "$status" = PASS ] && [ -z "$reason" ]; then
      passed=$((passed + 1))
    elif [ "$status" = PASS ]; then
      echo "test-top: FAIL $build $test passes but is listed as a known failure"
      failed=$((failed + 1))
    elif [ -n "$reason" ]; then
      echo "test-top: known failure $build $test ($reason)"
      expected=$((expected + 1))
    else
      where="see $log"
      [ -z "$status" ] && where="no result in $log"
      echo "test-top: FAIL $build $test, $where"
      failed=$((failed + 1))
    fi
  done
done

echo "test-top: $expected known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
