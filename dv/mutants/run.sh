#!/usr/bin/env bash
# Run the mutants of the enabled units
set -euo pipefail

table=${MUTANTS_TABLE:-dv/mutants/mutants.tsv}
enabled=${MUTANTS_ENABLED:-dv/mutants/enabled}
out=${MUTANTS_BUILD:-build/mutants}
killed=0
survived=0
broken=0

while IFS=$'\t' read -r id unit file line kind old new target; do
  case $id in '#'* | id | '') continue ;; esac
  if ! grep -qx "$unit" "$enabled"; then
    echo "mutants: $id skipped, $unit not enabled"
    continue
  fi

  # Apply the change to a copy of rtl/
  dir=$out/$id
  rm -rf "$dir"
  mkdir -p "$dir"
  cp -r rtl "$dir/rtl"
  copy=$dir/$file
  if ! OLD=$old NEW=$new awk -v line="$line" '
      FNR == line {
        at = index($0, ENVIRON["OLD"])
        if (at == 0) exit 1
        $0 = substr($0, 1, at - 1) ENVIRON["NEW"] substr($0, at + length(ENVIRON["OLD"]))
        found = 1
      }
      { print }
      END { exit !found }' "$file" > "$copy.new"; then
    echo "mutants: $id old text not found at $file:$line" >&2
    exit 1
  fi
  mv "$copy.new" "$copy"

  # Build and run the named test against the copy
  echo "mutants: $id $kind $file:$line, $target"
  if ! make -s "$target-build" RTL_DIR="$dir/rtl" BUILD="$dir/build" > "$dir/build.log" 2>&1; then
    echo "mutants: $id no build"
    broken=$((broken + 1))
  else
    # A wall-clock time-out is no kill, only the testbench's own checks are
    status=0
    timeout 900 make -s "$target" RTL_DIR="$dir/rtl" BUILD="$dir/build" > "$dir/test.log" 2>&1 \
      || status=$?
    if [ "$status" -eq 0 ]; then
      echo "mutants: $id survived"
      survived=$((survived + 1))
    elif [ "$status" -eq 124 ]; then
      echo "mutants: $id timed out"
      broken=$((broken + 1))
    else
      echo "mutants: $id killed"
      killed=$((killed + 1))
    fi
  fi
done < "$table"

echo "mutants: $killed killed, $survived survived, $broken no build or timed out"
echo "$killed passed, $((survived + broken)) failed"
[ $((survived + broken)) -eq 0 ]
