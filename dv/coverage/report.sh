#!/usr/bin/env bash
# Coverage report and check
set -uo pipefail

data=$1
out=$2
minimum=$3
models=$4
units=$5
exclusions=dv/coverage/exclusions.vlt
failed=0
mkdir -p "$out"
rm -rf "$out/flat" "$out/annotated"
mkdir -p "$out/flat"

fail() {
  echo "coverage: FAIL $*"
  failed=$((failed + 1))
}

# Check that every bench wrote data, from both builds where it has two
for item in $models; do
  model=${item%%:*}
  need=${item##*:}
  found=$(find "$data" -name "$model-*.dat" 2>/dev/null | wc -l)
  echo "coverage: $model, $found data files"
  [ "$found" -ge "$need" ] || fail "$model wrote $found data files, expected at least $need"
done

# Check that every exclusion has its reason on the comment line above it
if [ ! -f "$exclusions" ]; then
  fail "$exclusions is missing"
else
  awk '/^ *coverage_off/ { if (prev !~ /^ *\/\/ *[A-Za-z]/) { print FILENAME ":" FNR; bad++ } }
    { prev = $0 } END { exit bad > 0 }' "$exclusions" \
    || fail "an exclusion in $exclusions has no reason"
  echo "coverage: $(grep -c '^ *coverage_off' "$exclusions") exclusions in $exclusions"
fi

# Drop the instance names, so that a line counts once whichever bench or instance reached it
for file in "$data"/*.dat; do
  [ -e "$file" ] || continue
  sed $'s/\001h\002[^\001\']*//' "$file" > "$out/flat/$(basename "$file")"
done
if ! verilator_coverage --write "$out/merged.dat" "$out/flat"/*.dat > "$out/merge.log" 2>&1; then
  cat "$out/merge.log"
  fail "verilator_coverage could not merge the data"
fi

# Print verilator_coverage's line and branch summary of the points in some files
summary() {
  local name=$1 pattern=$2 dir=$out/annotated/$1
  mkdir -p "$dir"
  { head -1 "$out/merged.dat"; grep -aE $'\001f\002('"$pattern"')'$'\001' "$out/merged.dat"; } \
    > "$out/$name.dat"
  verilator_coverage --annotate "$dir" "$out/$name.dat" > "$out/$name.log" 2>&1 \
    || { cat "$out/$name.log"; fail "verilator_coverage failed on $name"; return; }
  awk -v name="$name" -v minimum="$minimum" '
    $1 == "line" || $1 == "branch" {
      split($0, parts, /[(\/)]/)
      hit[$1] = parts[2] + 0
      total[$1] = parts[3] + 0
    }
    END {
      if (!("line" in total) || !("branch" in total)) { print "coverage: FAIL " name ", no summary"; exit 1 }
      bad = 0
      for (type in total) {
        percent[type] = total[type] ? 100 * hit[type] / total[type] : 0
        if (total[type] == 0 || percent[type] < minimum) bad = 1
      }
      printf "coverage: %-10s lines %6d of %6d %5.1f%%, branches %6d of %6d %5.1f%%%s\n", name,
        hit["line"], total["line"], percent["line"], hit["branch"], total["branch"],
        percent["branch"], bad ? ", below " minimum "%" : ""
      exit bad
    }' "$out/$name.log"
}

# Report each unit, then the whole RTL
below=0
for unit in $units; do
  case $unit in
    top) pattern='rtl/thr_[a-z_]*\.sv' ;;
    *) pattern="rtl/$unit/[a-z0-9_]*\\.sv" ;;
  esac

  # Skip a unit whose files hold only instances and assignments, which carry no points
  if ! grep -aqE $'\001f\002('"$pattern"')'$'\001' "$out/merged.dat"; then
    echo "coverage: $unit has no line or branch points"
    continue
  fi
  summary "$unit" "$pattern" || below=$((below + 1))
done
summary total 'rtl/[a-z0-9_/]*\.sv' || fail "RTL total below $minimum% of lines or branches"
echo "coverage: $below units below $minimum%, misses marked %000000 in $out/annotated"

# Every cover point of the bind modules must be declared, built and hit
declared=$(grep -ohE '^ *c_[a-z0-9_]+ *:' dv/coverage/*.sv | tr -d ' :' | sort -u)
points=0
for point in $declared; do
  count=$(grep -aE $'\001t\002user\001.*\001o\002'"$point"$'(\001|\')' "$out/merged.dat" \
    | awk '{ sum += $NF; found = 1 } END { if (found) print sum; else print "none" }')
  points=$((points + 1))
  if [ "$count" = none ]; then
    fail "cover point $point is in no build"
  elif [ "$count" -eq 0 ]; then
    fail "cover point $point never hit"
  else
    echo "coverage: cover point $point hit $count times"
  fi
done
[ "$points" -gt 0 ] || fail "no cover points declared in dv/coverage"

echo "coverage: $points cover points, $failed failures"
[ "$failed" -eq 0 ]
