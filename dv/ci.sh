#!/usr/bin/env bash
# lint, elaboration, tests and mutants, with one total line at the end
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build"
passed=0
failed=0

check() {
  local name=$1
  shift
  if "$@" > "$build/$name.log" 2>&1; then
    passed=$((passed + 1))
    echo "PASS  $name"
  else
    failed=$((failed + 1))
    echo "FAIL  $name (log: $build/$name.log)"
    tail -20 "$build/$name.log"
  fi
}

check lint make -s lint BUILD="$build"
check elab make -s elab BUILD="$build"

# runs a script that ends with its own total line and adds that line to the totals
totals() {
  local name=$1 script=$2
  local line
  "$script" | tee "$build/$name.log"
  line=$(tail -1 "$build/$name.log")
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    failed=$((failed + 1))
    echo "FAIL  $name: no total line"
  fi
}

totals tests dv/run_tests.sh
totals mutants dv/mutants/run.sh

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
