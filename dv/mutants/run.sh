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
mkdir -p "$build"

run_one() {
  local id=$1 unit=$2 file=$3 line=$4 old=$5 new=$6 test=$7
  local root=$8 build=$9 seeds=${10}
  local copy=$build/$id
  [ -n "$id" ] && [ -n "$build" ] || return 1
  rm -rf "$copy"
  mkdir -p "$copy"
  cp -r "$root/rtl" "$root/dv" "$root/Makefile" "$copy/"
  if [ "$(sed -n "${line}p" "$copy/$file")" != "$old" ]; then
    echo "GONE" > "$copy/status"
    return
  fi
  cp -r "$copy/rtl" "$copy/gold"
  printf '%s\n' "$new" > "$copy/new_line"
  awk -v n="$line" 'NR == FNR { text = $0; next } FNR == n { print text; next } { print }' \
    "$copy/new_line" "$copy/$file" > "$copy/mutated" && mv "$copy/mutated" "$copy/$file"
  if ! ( cd "$copy" && make -s "build/unit/$test/sim" BUILD=build JOBS=1 > build.log 2>&1 ); then
    echo "NOBUILD" > "$copy/status"
    return
  fi

  # the first seed that fails kills the mutant, and a wall-clock timeout never does
  local seed
  for seed in $seeds; do
    if ! ( cd "$copy" && make -s -o "build/unit/$test/sim" "unit-$test" BUILD=build SEED="$seed" \
      RUN_TIMEOUT=600 > "seed$seed.log" 2>&1 ); then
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
  local start=$SECONDS
  ( cd "$copy" && timeout -k 10 900 eqy -j 2 -d eqy -f "dv/mutants/eqy/$id.eqy" \
    > eqy.log 2>&1 )
  local rc=$?
  echo "$((SECONDS - start))" > "$copy/eqy_seconds"
  if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$copy/eqy.log"; then
    echo "EQUIVALENT" > "$copy/status"
  elif [ $rc -eq 124 ] || [ $rc -eq 137 ]; then
    echo "EQY_TIMEOUT" > "$copy/status"
  else
    echo "EQY_FAIL" > "$copy/status"
  fi
}
export -f prove
export -f run_one

if [ ! -f "$table" ]; then
  echo "FAIL  no mutant table"
  echo "0 passed, 1 failed"
  exit 1
fi

# mutants with an equivalence proof start first, because a survivor's proof takes longest
for proved in 1 0; do
  while IFS=$'\t' read -r id unit kind file line old new test; do
    [[ $id =~ ^# ]] && continue
    [ -z "$id" ] && continue
    grep -qx "$unit" "$enabled" 2> /dev/null || continue
    [ -f "dv/mutants/eqy/$id.eqy" ] && has_proof=1 || has_proof=0
    [ "$has_proof" = "$proved" ] || continue
    printf '%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0%s\0' "$id" "$unit" "$file" "$line" "$old" \
      "$new" "$test" "$root" "$build" "$seeds"
  done < "$table"
done | xargs -0 -r -n 10 -P "$parallel" bash -c 'run_one "$@"' _

passed=0
failed=0
while IFS=$'\t' read -r id unit kind file line old new test; do
  [[ $id =~ ^# ]] && continue
  [ -z "$id" ] && continue
  grep -qx "$unit" "$enabled" 2> /dev/null || continue
  status=$(cat "$build/$id/status" 2> /dev/null || echo MISSING)
  seed=
  if [[ $status == KILLED* ]]; then
    seed=", seed ${status##* }"
    status=KILLED
  fi
  waived=$(grep -E "^${id}[[:space:]]" dv/mutants/waived.txt 2> /dev/null | cut -f2-)
  known=$(grep -E "^${id}[[:space:]]" dv/mutants/known_survivors.txt 2> /dev/null | cut -f2-)
  if [ "$status" = KILLED ]; then
    passed=$((passed + 1))
    echo "KILLED    $id $unit $file:$line ($test$seed)"
  elif [ "$status" = EQUIVALENT ]; then
    passed=$((passed + 1))
    echo "EQUIVALENT $id $unit $file:$line (eqy, $(cat "$build/$id/eqy_seconds") s)"
  elif [ "$status" = SURVIVED ] && [ -n "$waived" ]; then
    passed=$((passed + 1))
    echo "WAIVED    $id $unit $file:$line: $waived"
  elif [ "$status" = SURVIVED ] && [ -n "$known" ]; then
    echo "KNOWN     $id $unit $file:$line: $known"
  else
    failed=$((failed + 1))
    echo "$status  $id $unit $file:$line ($test)"
  fi
done < "$table"
echo "$passed passed, $failed failed"
[ "$failed" -eq 0 ]
