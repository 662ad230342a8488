#!/usr/bin/env bash
# proves the units with table copies equivalent to the RTL of an earlier commit, read as gold
set -u
cd "$(dirname "$0")/../../.."
root=$PWD
gold=${1:?usage: run.sh GOLD_COMMIT [proof ...]}
shift
proofs=${*:-router admit format match kf_lane const_regs seed}
work=$(realpath -m "${BUILD:-build}")/eqy_tables
rm -rf "$work"
mkdir -p "$work/gold"
git archive "$gold" rtl | tar -x -C "$work/gold" --strip-components=1 || exit 1
ln -s "$root/rtl" "$work/rtl"

# the partition step recurses once per cell of a cone and overflows the default stack
ulimit -s unlimited

fail=0
for proof in $proofs; do
  ( cd "$work" && timeout -k 10 1800 eqy -j 2 -d "$proof" -f "$root/dv/eqy/tables/$proof.eqy" \
    > "$proof.log" 2>&1 )
  rc=$?
  if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/$proof.log"; then
    echo "PASS $proof"
  else
    echo "FAIL $proof (rc $rc, $work/$proof.log)"
    fail=1
  fi
done
exit $fail
