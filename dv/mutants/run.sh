#!/usr/bin/env bash
# applies each listed mutant to a copy of the tree and runs the test that should catch it,
# then proves a survivor equivalent where dv/mutants/eqy holds a proof for it
set -u
cd "$(dirname "$0")/../.."
root=$PWD
build=${BUILD:-build}/mutants
table=dv/mutants/mutants.tsv
enabled=${MUTANT_UNITS:-dv/mutants/enabled_units.txt}
parallel=${PARALLEL:-$(nproc)}
seeds=${SEEDS:-1 2}
ids=${MUTANT_IDS:-}
base_results=${BASE_RESULTS:+$(cd "$BASE_RESULTS" 2> /dev/null && pwd)}
mkdir -p "$build"

# every copy compiles through the object cache of the main build, so that only the files that
# the mutated line changes are compiled again
CCACHE_DIR=${CCACHE_DIR:-$(cd "$build/.." && pwd)/ccache}
export CCACHE_DIR

# a row runs when its unit is enabled and, where MUTANT_IDS lists rows, it is one of them
selected() {
  grep -qx "$1" "$enabled" 2> /dev/null && { [ -z "$ids" ] || [[ " $ids " == *" $2 "* ]]; }
}

# adds the CPU seconds of a command to one account of the row in copy (build, run or eqy)
timed() {
  local account=$1 rc
  shift
  local TIMEFORMAT='%3U %3S'
  { time "$@"; } 2> "$copy/time.tmp"
  rc=$?
  awk -v account="$account" 'NF == 2 { printf "%s %.1f\n", account, $1 + $2 }' \
    "$copy/time.tmp" >> "$copy/cpu"
  rm -f "$copy/time.tmp"
  return $rc
}

# a finished row keeps its status, times and logs, and its tree, objects and proof files go
trim() {
  local copy=$1
  [ -n "$copy" ] && [ -d "$copy" ] || return 0
  find "$copy" -mindepth 1 -maxdepth 1 -type d -exec rm -rf {} +
  find "$copy" -mindepth 1 -maxdepth 1 -type f ! -name status ! -name cpu ! -name seconds \
    ! -name reused ! -name eqy_seconds ! -name '*.log' -delete
}

build_bench() {
  ( cd "$copy" && make -s "build/unit/$1/sim" BUILD=build JOBS=1 > build.log 2>&1 )
}

run_eqy() {
  ( cd "$copy" && timeout -k 10 1800 eqy -j 2 -d eqy -f "dv/mutants/eqy/$1.eqy" > eqy.log 2>&1 )
}

run_seed() {
  ( ulimit -t "$2" && cd "$copy" && make -s -o "build/unit/$1/sim" "unit-$1" \
    BUILD=build SEED="$3" RUN_TIMEOUT=3600 > "seed$3.log" 2>&1 )
}

# a test that fails without a mutant can kill none, so its rows are not run and count as failed
run_base() {
  local test=$1 root=$2 build=$3 seeds=$4 reuse=$5
  local copy=$build/base/$test
  [ -n "$test" ] && [ -n "$build" ] || return 1
  rm -rf "$copy"
  mkdir -p "$copy"

  # make ci passes the results of its own unit runs on the same tree and seeds, which then
  # stand for the base run
  if [ -n "$reuse" ]; then
    local seed passed=1 result wall longest=0
    for seed in $seeds; do
      read -r result wall _ < "$reuse/unit-$test.seed$seed.status" 2> /dev/null || result=
      [ "$result" = pass ] || passed=0
      [[ ${wall:-} =~ ^[0-9]+$ ]] && [ "$wall" -gt "$longest" ] && longest=$wall
    done
    if [ $passed = 1 ]; then
      echo "$longest" > "$copy/seconds"
      echo "PASSED" > "$copy/status"
      echo "$reuse" > "$copy/reused"
      return
    fi
  fi
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"
  if ! timed build build_bench "$test"; then
    echo "NOBUILD" > "$copy/status"
    trim "$copy"
    return
  fi
  # limited by CPU time like the mutant runs below, so that a loaded machine fails no base
  local seed begin longest=0
  for seed in $seeds; do
    begin=$SECONDS
    if ! timed run run_seed "$test" 600 "$seed"; then
      echo "FAILED seed $seed" > "$copy/status"
      trim "$copy"
      return
    fi
    [ $((SECONDS - begin)) -gt "$longest" ] && longest=$((SECONDS - begin))
  done
  echo "$longest" > "$copy/seconds"
  echo "PASSED" > "$copy/status"
  trim "$copy"
}

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local root=$8 build=$9 seeds=${10}
  local copy=$build/$id
  [ -n "$id" ] && [ -n "$build" ] || return 1
  rm -rf "$copy"
  mkdir -p "$copy"
  if [ "$(cat "$build/base/$test/status" 2> /dev/null)" != PASSED ]; then
    echo "NOBASE" > "$copy/status"
    return
  fi
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "GONE" > "$copy/status"
    return
  fi
  cp -r "$copy/rtl" "$copy/gold"
  printf '%s\n' "$new" > "$copy/new_line"
  awk -v n="$line" 'NR == FNR { text = $0; next } FNR == n { print text; next } { print }' \
    "$copy/new_line" "$copy/$file" > "$copy/mutated" && mv "$copy/mutated" "$copy/$file"
  if ! timed build build_bench "$test"; then
    echo "NOBUILD" > "$copy/status"
    return
  fi

  # the first seed that fails kills the mutant, and a timeout never does. A run may use ten
  # times the longest base run and one minute more of CPU, up to 600 s, so that a hung mutant
  # frees its core early. The limit is on CPU time because a starved run on a loaded machine
  # took ten times its CPU time in wall time, and the wall-clock limit is only a backstop.
  local seed limit
  limit=$(($(cat "$build/base/$test/seconds" 2> /dev/null || echo 60) * 10 + 60))
  [ "$limit" -gt 600 ] && limit=600
  for seed in $seeds; do
    if ! timed run run_seed "$test" "$limit" "$seed"; then
      if grep -q '^FAIL timeout' "$copy/seed$seed.log"; then
        echo "TIMEOUT" > "$copy/status"
      else
        echo "KILLED seed $seed" > "$copy/status"
      fi
      return
    fi
  done
  if [ -f "$copy/dv/mutants/eqy/$id.eqy" ]; then
    prove "$id" "$copy"
  else
    echo "SURVIVED" > "$copy/status"
  fi
}

# a survivor with a proof is compared with the unmutated copy of its RTL, read as gold
prove() {
  local id=$1 copy=$2
  local start=$SECONDS rc
  timed eqy run_eqy "$id"
  rc=$?
  echo "$((SECONDS - start))" > "$copy/eqy_seconds"
  if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$copy/eqy.log"; then
    echo "EQUIVALENT" > "$copy/status"
  elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "EQY_TIMEOUT" > "$copy/status"
  else
    echo "EQY_FAIL" > "$copy/status"
  fi
}

# the copy of a row goes as soon as the row has its status, to keep the build folder small
run_row() {
  run_one "$@"
  trim "$9/$1"
}
export -f timed trim build_bench run_eqy run_seed prove run_one run_base run_row

if [ ! -f "$table" ]; then
  echo "FAIL  no mutant table"
  echo "0 passed, 1 failed"
  exit 1
fi

# the time line gives the CPU time of every build, run and proof, which CI must fit on two cores
TIMEFORMAT='mutant run: %0R s elapsed, %0U s user, %0S s system'
time {
rm -rf "$build/base"
while IFS=$'\t' read -r id unit kind file line old new test; do
  [[ $id =~ ^# ]] && continue
  [ -z "$id" ] && continue
  selected "$unit" "$id" && echo "$test"
done < "$table" | sort -u | while read -r test; do
  printf '%s\0%s\0%s\0%s\0%s\0' "$test" "$root" "$build" "$seeds" "$base_results"
done | xargs -0 -r -n 5 -P "$parallel" bash -c 'run_base "$@"' _

# mutants with an equivalence proof start first, because a survivor's proof takes longest
for proved in 1 0; do
  while IFS=$'\t' read -r id unit kind file line old new test; do
    [[ $id =~ ^# ]] && continue
    [ -z "$id" ] && continue
    selected "$unit" "$id" || continue
    [ -f "dv/mutants/eqy/$id.eqy" ] && has_proof=1 || has_proof=0
    [ "$has_proof" = "$proved" ] || continue
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" \
      "$new" "$test" "$root" "$build" "$seeds"
  done < "$table"
done | xargs -0 -r -n 10 -P "$parallel" bash -c 'run_row "$@"' _
}

for status_file in "$build"/base/*/status; do
  [ -f "$status_file" ] || continue
  test=$(basename "$(dirname "$status_file")")
  reused=$(cat "$(dirname "$status_file")/reused" 2> /dev/null)
  echo "BASE      unit-$test $(cat "$status_file")${reused:+ (runs of $reused)}"
done

passed=0
failed=0
skipped=0
killed=0
equivalent=0
waived_rows=0
known_rows=0
while IFS=$'\t' read -r id unit kind file line old new test; do
  [[ $id =~ ^# ]] && continue
  [ -z "$id" ] && continue
  if ! selected "$unit" "$id"; then
    skipped=$((skipped + 1))
    echo "SKIPPED   $id $unit $file:$line"
    continue
  fi
  status=$(cat "$build/$id/status" 2> /dev/null || echo MISSING)
  seed=
  if [[ $status == KILLED* ]]; then
    seed=", seed ${status##* }"
    status=KILLED
  fi
  cpu=$(awk '{ total += $2 } END { printf "%.0f", total }' "$build/$id/cpu" 2> /dev/null)
  waived=$(grep -E "^${id}[[:space:]]" dv/mutants/waived.txt 2> /dev/null | cut -f2-)
  known=$(grep -E "^${id}[[:space:]]" dv/mutants/known_survivors.txt 2> /dev/null | cut -f2-)
  if [ "$status" = KILLED ]; then
    passed=$((passed + 1))
    killed=$((killed + 1))
    echo "KILLED    $id $unit $file:$line ($test$seed, cpu ${cpu:-0} s)"
  elif [ "$status" = EQUIVALENT ]; then
    passed=$((passed + 1))
    equivalent=$((equivalent + 1))
    echo "EQUIVALENT $id $unit $file:$line (eqy, $(cat "$build/$id/eqy_seconds") s, cpu ${cpu:-0} s)"
  elif [ "$status" = SURVIVED ] && [ -n "$waived" ]; then
    passed=$((passed + 1))
    waived_rows=$((waived_rows + 1))
    echo "WAIVED    $id $unit $file:$line: $waived"
  elif [ "$status" = SURVIVED ] && [ -n "$known" ]; then
    known_rows=$((known_rows + 1))
    echo "KNOWN     $id $unit $file:$line: $known"
  elif [ "$status" = NOBASE ]; then
    failed=$((failed + 1))
    echo "NOBASE    $id $unit $file:$line (unit-$test fails without the mutant)"
  else
    failed=$((failed + 1))
    echo "$status  $id $unit $file:$line ($test)"
  fi
done < "$table"

# CPU seconds by account over the rows and the base runs
cat "$build"/*/cpu "$build"/base/*/cpu 2> /dev/null |
  awk '{ total[$1] += $2 } END { printf "mutant cpu: build %.0f s, runs %.0f s, eqy %.0f s\n", \
    total["build"], total["run"], total["eqy"] }'
echo "mutant rows: $((passed + failed + known_rows)) run, $killed killed, $equivalent proved equivalent," \
  "$waived_rows waived, $known_rows known survivors, $failed failed, $skipped skipped"
[ "$skipped" -eq 0 ] || echo "$skipped rows skipped, not in $enabled${ids:+ or not in MUTANT_IDS}"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
