#!/usr/bin/env bash
# runs every unit and top-level test, prints one line per test and the totals
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
parallel=${PARALLEL:-4}
mkdir -p "$build/results"
rm -f "$build/results"/*

tests=()
for dir in dv/unit/*/; do
  tests+=("unit-$(basename "$dir")")
done
if [ -f dv/tb/tests.txt ]; then
  while read -r name; do
    [ -n "$name" ] && tests+=("tb-$name")
  done < <(grep -v '^#' dv/tb/tests.txt)
fi

run_one() {
  local target=$1 build=$2
  if make -s "$target" BUILD="$build" JOBS=2 > "$build/results/$target.log" 2>&1; then
    echo pass > "$build/results/$target.status"
  else
    echo fail > "$build/results/$target.status"
  fi
}
export -f run_one

# the top-level bench is built once before its tests run
if [ -f dv/tb/tb.mk ]; then
  make -s tb-build BUILD="$build" > "$build/results/tb-build.log" 2>&1 || true
fi
printf '%s\n' "${tests[@]}" | xargs -P "$parallel" -I{} bash -c 'run_one {} '"$build"

passed=0
failed=0
known=0
for target in "${tests[@]}"; do
  status=$(cat "$build/results/$target.status" 2>/dev/null || echo fail)
  reason=$(grep -E "^${target}[[:space:]]" dv/known_failures.txt 2>/dev/null | cut -f2-)
  if [ "$status" = pass ]; then
    passed=$((passed + 1))
    echo "PASS  $target"
  elif [ -n "$reason" ]; then
    known=$((known + 1))
    echo "KNOWN $target: $reason"
  else
    failed=$((failed + 1))
    echo "FAIL  $target (log: $build/results/$target.log)"
  fi
done
echo "$known failed as listed in the known issues"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
