#!/usr/bin/env bash
# Run the top-level tests on both builds
set -uo pipefail

build_dir=$1
seed=$2
shift 2
tests=("$@")
known=dv/tests/known_failures.txt
passed=0
failed=0
expected=0

# Split the large build four ways and the small build two ways, since the large build
# simulates about three times slower. TOP_SHARDS sets one count for both.
declare -A shards=([large]=${TOP_SHARDS:-4} [small]=${TOP_SHARDS:-2})
for build in large small; do
  [[ ${shards[$build]} =~ ^[1-9][0-9]*$ ]] \
    || { echo "test-top: TOP_SHARDS must be a positive count"; exit 1; }
done

# Processor seconds of each test at seed 1 in two shards per build, large then small. A
# test that loads the tables first in its shard takes longer. A test missing here counts
# as a minute.
times="
registers 1 1
register_header 138 21
table_access 18 6
generation 4 2
swap_traffic 12 4
swap_straddle 4 1
parser_cases 3 2
random_flags 14 19
random_traffic 106 35
counters 51 15
reset_mid_traffic 3 1
reset_one_cycle 91 12
reset_power_up 92 20
throughput_64 1 1
jumbo_then_small 1 1
latency_64 1 1
rules_basic 20 7
rules_placed 5 1
perf_full_tables 129 22
perf_short_bytes 19 10
perf_short_bytes_tables 209 24
perf_context_miss 15 5
perf_bloom_rate 9 12
perf_all_hits 54 13
perf_all_hits_chain 18 14
perf_all_hits_nested 13 9
swap_all_flows 73 12
swap_tail_positions 20 40
context_errors 4 1
random_long 62 66
verdict_fifo_full 3 1
review_same_cycle_duplicates 150 35
review_all_hits_distinct 170 20
review_pure_acks_after_swap 195 37
review_fin_after_swap 10 7
review_context_error_writes 7 1
review_carried_bounds 4 2
control_under_traffic 120 15
"

test_time() {
  awk -v test="$1" -v column="$2" \
    '$1 == test { print $column; found = 1; exit } END { if (!found) print 60 }' <<< "$times"
}

# Cut each build's list into consecutive runs of about equal time. Neighbouring tests
# often load the same tables, and a shard's first load writes every entry, because its
# process starts with unknown table RAM. A test draws its traffic from the random stream
# that the tests before it in its shard leave behind, so rerun a failure with its whole
# shard list.
declare -A shard_of
for build in large small; do
  count=${shards[$build]}
  column=2
  [ "$build" = small ] && column=3
  weights=()
  left=0
  for i in "${!tests[@]}"; do
    weights[i]=$(test_time "${tests[$i]}" "$column")
    left=$((left + weights[i]))
  done
  shard=0
  share=$(((left + count - 1) / count))
  sum=0
  for i in "${!tests[@]}"; do
    # Start the next shard when this test would overshoot the share more than stopping short
    if [ "$shard" -lt $((count - 1)) ] && [ "$sum" -gt 0 ] \
        && [ $((2 * sum + weights[i])) -gt $((2 * share)) ]; then
      left=$((left - sum))
      shard=$((shard + 1))
      share=$(((left + count - shard - 1) / (count - shard)))
      sum=0
    fi
    shard_of[$build:$i]=$shard
    sum=$((sum + weights[i]))
  done
done

# Run one shard, and note when each of its tests starts and ends
run_shard() {
  local build=$1 shard=$2 log=$3 line
  shift 3
  local start=$SECONDS
  timeout 5400 "$build_dir/$build/Vthr_top" +verilator+rand+reset+2 +verilator+seed+"$seed" \
    --seed "$seed" "$@" 2>&1 \
    | while IFS= read -r line; do
        printf '%s\n' "$line"
        case $line in
          "$build "*": seed "*) printf '%s start %s\n' "${line%%:*}" "$EPOCHSECONDS" >> "$log.times" ;;
          PASS\ * | FAIL\ *) printf '%s end %s\n' "$(cut -d' ' -f2,3 <<< "$line")" "$EPOCHSECONDS" >> "$log.times" ;;
        esac
      done > "$log"
  echo "test-top: $build shard $((shard + 1)) of ${shards[$build]} ended in $((SECONDS - start)) s"
}

# Build one model when TOP_MAKE is set, then start its shards. The small build's tests
# run while the large build still compiles.
run_build() {
  local build=$1 shard list log
  rm -f "$build_dir/$build".[0-9]*.log "$build_dir/$build".[0-9]*.log.times
  if [ -n "${TOP_MAKE:-}" ]; then
    local start=$SECONDS
    if ! $TOP_MAKE "$build_dir/$build/Vthr_top"; then
      echo "test-top: FAIL the $build build"
      return
    fi
    echo "test-top: $build build ready in $((SECONDS - start)) s"
  fi
  for ((shard = 0; shard < ${shards[$build]}; shard++)); do
    list=()
    for i in "${!tests[@]}"; do
      [ "${shard_of[$build:$i]}" -eq "$shard" ] && list+=("${tests[$i]}")
    done
    [ ${#list[@]} -eq 0 ] && continue
    log=$build_dir/$build.$((shard + 1)).log
    echo "test-top: $build shard $((shard + 1)) of ${shards[$build]}, ${#list[@]} tests: ${list[*]}"
    run_shard "$build" "$shard" "$log" "${list[@]}" &
  done
  wait
}

# Run both builds at once, each shard in its own process
for build in large small; do
  echo "test-top: $build build, $# tests, seed $seed"
  run_build "$build" &
done
wait

for build in large small; do
  for ((shard = 0; shard < ${shards[$build]}; shard++)); do
    log=$build_dir/$build.$((shard + 1)).log
    [ -f "$log" ] || continue
    grep -E "^(PASS|FAIL|(large|small) )" "$log" | sed 's/^/test-top:   /'
  done

  # Print each test's wall time, longest first, to keep the table above current
  cat "$build_dir/$build".*.log.times 2>/dev/null \
    | awk '$3 == "start" { start[$2] = $4 } $3 == "end" && ($2 in start) { print $4 - start[$2], $2 }' \
    | sort -rn | awk -v build="$build" '{ printf "test-top: %s %s took %d s\n", build, $2, $1 }'

  for i in "${!tests[@]}"; do
    test=${tests[$i]}
    log=$build_dir/$build.$((shard_of[$build:$i] + 1)).log
    status=$(grep -E "^(PASS|FAIL) $build $test " "$log" 2>/dev/null | tail -1 | cut -d' ' -f1)
    entry=$(awk -v build="$build" -v test="$test" '$1 == build && $2 == test { print; exit }' "$known")
    target=$(awk '{ print $3 }' <<< "$entry")
    reason=$(awk '{ $1 = ""; $2 = ""; $3 = ""; sub(/^ +/, ""); print }' <<< "$entry")

    # Count the test's own errors, stops and missed targets in its shard log
    lines=$(awk -v first="$build $test: seed" -v last="$build $test " '
      index($0, first) == 1 { inside = 1; next }
      inside && /^(PASS|FAIL) / && index(substr($0, 6), last) == 1 { exit }
      inside && /^  (error|stopped|miss): / { print }' "$log" 2>/dev/null)
    errors=$(grep -cE '^  (error|stopped): ' <<< "$lines")
    misses=$(grep -c '^  miss: ' <<< "$lines")
    other_misses=$(grep '^  miss: ' <<< "$lines" | grep -vc "^  miss: $target: ")

    # Judge each result against the known-failure list. A listed test is known only when
    # it missed its own target and nothing else went wrong.
    if [ "$status" = PASS ] && [ -z "$entry" ]; then
      passed=$((passed + 1))
    elif [ "$status" = PASS ]; then
      echo "test-top: FAIL $build $test passes but is listed as a known failure"
      failed=$((failed + 1))
    elif [ -z "$status" ]; then
      echo "test-top: FAIL $build $test, no result in $log"
      failed=$((failed + 1))
    elif [ -n "$entry" ] && [ "$misses" -gt 0 ] && [ "$errors" -eq 0 ] && [ "$other_misses" -eq 0 ]; then
      echo "test-top: known failure $build $test, $target target missed in $misses checks ($reason)"
      expected=$((expected + 1))
    else
      if [ -n "$entry" ]; then
        echo "test-top: FAIL $build $test, listed for its $target target, but with $misses misses," \
          "$other_misses of another target and $errors errors, see $log"
      else
        echo "test-top: FAIL $build $test, see $log"
      fi
      head -20 <<< "$lines" | sed '/^$/d; s/^/test-top:   /'
      failed=$((failed + 1))
    fi
  done
done

echo "test-top: $expected known failures"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
