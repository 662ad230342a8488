#!/usr/bin/env bash
# runs every unit and top-level test, prints one line per test and the totals
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
parallel=${PARALLEL:-4}
coverage=${COVERAGE:-0}
mkdir -p "$build/results" "$build/coverage"
rm -f "$build/results"/*
[ "$coverage" = 1 ] && rm -f "$build/coverage"/*.dat

tests=()
for dir in dv/unit/*/; do
  tests+=("unit-$(basename "$dir")")
done
if [ -f dv/tb/tests.txt ]; then
  while read -r name; do
    [ -n "$name" ] && tests+=("tb-$name")
  done < <(grep -v '^#' dv/tb/tests.txt)
  tests+=(meas-efficiency meas-fit meas-isolation)
fi

run_one() {
  local target=$1 build=$2 coverage=$3
  local keep=()
  # a test of the bench waits for its build and never rebuilds it, to avoid parallel builds in one folder
  if [[ ($target == tb-* || $target == meas-*) && $target != tb-build ]]; then
    while [ ! -f "$build/results/tb-build.done" ]; do
      sleep 5
    done
    keep=(-o "$build/tb/sim")
  fi
  if make -s "${keep[@]}" "$target" BUILD="$build" JOBS=2 COVERAGE="$coverage" \
    > "$build/results/$target.log" 2>&1; then
    echo pass > "$build/results/$target.status"
  else
    echo fail > "$build/results/$target.status"
  fi
  [ "$target" = tb-build ] && touch "$build/results/tb-build.done"
}
export -f run_one

# the top-level bench builds beside the unit tests, and its tests queue behind them
queue=("${tests[@]}")
if [ -f dv/tb/tb.mk ]; then
  queue=(tb-build "${tests[@]}")
else
  touch "$build/results/tb-build.done"
fi
printf '%s\n' "${queue[@]}" | xargs -P "$parallel" -I{} bash -c "run_one {} $build $coverage"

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
