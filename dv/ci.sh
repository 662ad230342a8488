#!/usr/bin/env bash
# lint, elaboration, tests, formal and mutants, with one total line at the end
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
mkdir -p "$build"
passed=0
failed=0

# seconds taken by each step, printed after its result
started=$SECONDS
took() {
  echo "time  $1 $((SECONDS - started)) s"
  started=$SECONDS
}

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
  took "$name"
}

# runs a command that ends with its own total line and adds that line to the totals
totals() {
  local name=$1
  shift
  local line
  "$@" | tee "$build/$name.log"
  line=$(tail -1 "$build/$name.log")
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=$((passed + BASH_REMATCH[1]))
    failed=$((failed + BASH_REMATCH[2]))
  else
    failed=$((failed + 1))
    echo "FAIL  $name: no total line"
  fi
  took "$name"
}

check lint make -s lint BUILD="$build"
check elab make -s elab BUILD="$build"

# coverage is left out, because the instrumented tests take about 40 minutes on two cores
totals tests env BUILD="$build" dv/run_tests.sh

if [ -f dv/formal/formal.mk ]; then
  totals formal make -s formal BUILD="$build"
else
  failed=$((failed + 1))
  echo "FAIL  formal target missing"
fi

totals mutants env BUILD="$build" COVERAGE=0 dv/mutants/run.sh

echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
