#!/usr/bin/env bash
# proves the units that carry the records of the displaced build unchanged in the prompt build,
# against the RTL of an earlier commit, read as gold
set -u
cd "$(dirname "$0")/../../.."
root=$PWD
gold=${1:?usage: run.sh GOLD_COMMIT [proof ...]}
shift
proofs=${*:-admit_lane admit dup dupr format_load format}
work=$(realpath -m "${BUILD:-build}")/equiv_records
rm -rf "$work"
mkdir -p "$work/gold"
git archive "$gold" rtl | tar -x -C "$work/gold" --strip-components=1 || exit 1
ln -s "$root/rtl" "$work/rtl"

fail=0
for proof in $proofs; do
  ( cd "$work" && timeout -k 10 1800 yosys -q -l "$proof.log" "$root/dv/eqy/records/$proof.ys" \
    > /dev/null 2>&1 )
  rc=$?
  if [ $rc -eq 0 ] && grep -q "Equivalence successfully proven" "$work/$proof.log"; then
    echo "PASS $proof"
  else
    echo "FAIL $proof (rc $rc, $work/$proof.log)"
    fail=1
  fi
done
exit $fail
