#!/usr/bin/env bash
# lint, elaboration, tests, formal and mutants, with one total line at the end
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
step_timeout=${STEP_TIMEOUT:-3600}
results=$build/ci
mkdir -p "$results"
rm -f "$results"/*
start=$SECONDS

# benches keep only their binaries and logs, and the peak size of the build folder is sampled
# every 10 s, because a full folder ends the run with no space left on the device
export KEEP_OBJECTS=0
( while sleep 10; do du -sm "$build" 2> /dev/null | cut -f1; done > "$results/size" ) &
sampler=$!

# a step leaves its log in build and a line in results: passed, failed, seconds and a note,
# and the CPU seconds of all its processes in a file of its own. The time is taken in a subshell
# of its own, because the shell that reaps the side job would add its CPU time to the step.
TIMEFORMAT='%U %S'
timed_step() {
  local name=$1
  shift
  ( time timeout -k 30 "$step_timeout" "$@" > "$build/$name.log" 2>&1 ) 2> "$results/$name.cpu"
}

run_check() {
  local name=$1
  shift
  local begin=$SECONDS
  if timed_step "$name" "$@"; then
    echo "1 0 $((SECONDS - begin))" > "$results/$name"
  else
    echo "0 1 $((SECONDS - begin))" > "$results/$name"
  fi
}

# for a command that ends with its own total line. A missing total line, a timeout or a
# nonzero exit under a total without failures counts as one more failure.
run_totals() {
  local name=$1
  shift
  local begin=$SECONDS
  local status line passed=0 failed=1 note=
  timed_step "$name" "$@"
  status=$?
  line=$(tail -1 "$build/$name.log")
  if [[ $line =~ ^([0-9]+)\ passed,\ ([0-9]+)\ failed$ ]]; then
    passed=${BASH_REMATCH[1]}
    failed=${BASH_REMATCH[2]}
    if [ "$status" -ne 0 ] && [ "$failed" -eq 0 ]; then
      failed=1
      note="exited with $status"
    fi
  else
    note="no total line, exit $status"
  fi
  echo "$passed $failed $((SECONDS - begin)) $note" > "$results/$name"
}

# lint, elaboration and proofs run beside the simulations, to fill the cores that the
# last builds and proofs of each step leave idle
{
  run_check lint make -s lint BUILD="$build"
  run_check elab make -s elab BUILD="$build"
  if [ -f dv/formal/formal.mk ]; then
    run_totals formal make -s formal BUILD="$build" FORMAL_JOBS="$(nproc)"
  else
    echo "formal target missing" > "$build/formal.log"
    echo "0 1 0 formal target missing" > "$results/formal"
  fi
} &
side=$!

# coverage is left out, because the instrumented tests take about 40 minutes on two cores
# the top-level tests run on seed 1 only, because the second seed does not fit in the time of
# a CI run on two cores, and make seeds runs them on seeds 1 to 10
run_totals tests env BUILD="$build" SEEDS="1 2" TB_SEEDS=1 dv/run_tests.sh
# the unit runs of the tests step stand for the base runs of the mutants, on the same seeds
run_totals mutants env BUILD="$build" COVERAGE=0 SEEDS="1 2" BASE_RESULTS="$build/results" \
  dv/mutants/run.sh
wait "$side"
kill "$sampler" 2> /dev/null

passed=0
failed=0
cpu_total=0
for tool in verilator slang yosys sby eqy python3 make; do
  if ! command -v "$tool" > /dev/null; then
    failed=$((failed + 1))
    echo "FAIL  $tool is not installed"
  fi
done

for name in lint elab tests formal mutants; do
  read -r step_passed step_failed seconds note 2> /dev/null < "$results/$name" ||
    { step_passed=0; step_failed=1; seconds=0; note="no result"; }
  case $name in
    lint | elab)
      if [ "$step_failed" -eq 0 ]; then
        echo "PASS  $name"
      else
        echo "FAIL  $name (log: $build/$name.log)"
        tail -20 "$build/$name.log"
      fi
      ;;
    *)
      cat "$build/$name.log"
      [ -n "$note" ] && echo "FAIL  $name: $note"
      ;;
  esac
  cpu=$(awk 'NF == 2 { printf "%.0f", $1 + $2 }' "$results/$name.cpu" 2> /dev/null)
  echo "time  $name $seconds s, cpu ${cpu:-unknown} s"
  cpu_total=$((cpu_total + ${cpu:-0}))
  passed=$((passed + step_passed))
  failed=$((failed + step_failed))
done
echo "time  total $((SECONDS - start)) s, cpu $cpu_total s"
peak=$(sort -n "$results/size" 2> /dev/null | tail -1)
echo "disk  build folder at most ${peak:-unknown} MB"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
