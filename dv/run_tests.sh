#!/usr/bin/env bash
# runs every unit test on each seed of SEEDS and every top-level test on each seed of TB_SEEDS,
# one line per run and the totals
set -u
cd "$(dirname "$0")/.."
build=${BUILD:-build}
parallel=${PARALLEL:-$(nproc)}
seeds=${SEEDS:-1 2}
tb_seeds=${TB_SEEDS:-$seeds}
coverage=${COVERAGE:-0}
results=$build/results
mkdir -p "$results" "$build/coverage"
rm -f "$results"/*
[ "$coverage" = 1 ] && rm -f "$build/coverage"/*.dat

# the displaced build's tests join once rtl/gct_displaced.f exists and its top level elaborates,
# DISPLACED=0 or 1 decides it without the check
displaced=${DISPLACED:-auto}
if [ "$displaced" = auto ]; then
  if [ ! -f rtl/gct_displaced.f ]; then
    displaced=0
    echo "SKIP  displaced build tests: rtl/gct_displaced.f does not exist"
  elif make -s tb-displaced-elab BUILD="$build" > "$results/displaced-elab.log" 2>&1; then
    displaced=1
  else
    displaced=0
    echo "SKIP  displaced build tests: the displaced top level does not elaborate" \
      "(log: $results/displaced-elab.log)"
  fi
fi

runs=(make -f dv/run_tests.mk BUILD="$build" SEEDS="$seeds" TB_SEEDS="$tb_seeds" COVERAGE="$coverage"
  DISPLACED="$displaced" ONLY="${ONLY:-}")
mapfile -t tests < <("${runs[@]}" -s list)
if [ ${#tests[@]} -eq 0 ]; then
  echo "FAIL  no tests found"
  echo "0 passed, 1 failed"
  exit 1
fi

"${runs[@]}" -k -j "$parallel" TB_JOBS=$(((parallel + 1) / 2)) > "$results/make.log" 2>&1

passed=0
failed=0
known=0
# a known failure names a test, or one seed of it as in unit-match.seed3. The bench step of a
# measurement is never excused, and its measure step only when the bench step passed and
# measure.py marked a target missed.
for test in "${tests[@]}"; do
  test_seeds=$seeds
  [[ $test == unit-* ]] || test_seeds=$tb_seeds
  for seed in $test_seeds; do
    reason=$(grep -E "^${test}(\.seed${seed})?[[:space:]]" dv/known_failures.txt 2> /dev/null |
      head -1 | cut -f2-)
    if [[ $test == *.bench ]]; then
      reason=
    elif [[ $test == *.measure ]]; then
      bench=$(cut -d' ' -f1 "$results/${test%.measure}.bench.seed$seed.status" 2> /dev/null)
      [ "$bench" = pass ] && grep -q 'MISSED$' "$results/$test.seed$seed.log" 2> /dev/null || reason=
    fi
    status=$(cut -d' ' -f1 "$results/$test.seed$seed.status" 2> /dev/null)
    if [ "$status" = pass ]; then
      passed=$((passed + 1))
      echo "PASS  $test seed $seed"
    elif [ -n "$reason" ]; then
      known=$((known + 1))
      echo "KNOWN $test seed $seed: $reason"
    else
      failed=$((failed + 1))
      echo "FAIL  $test seed $seed (log: $results/$test.seed$seed.log)"
    fi
  done
done
echo "$known failed as listed in the known issues"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
