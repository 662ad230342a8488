#!/usr/bin/env bash
# proves the four-parameter Kalman lane equivalent to the RTL of an earlier commit, read as gold
set -u
cd "$(dirname "$0")/../../.."
root=$PWD
gold=${1:?usage: run.sh GOLD_COMMIT}
work=$(realpath -m "${BUILD:-build}")/eqy_kf
rm -rf "$work"
mkdir -p "$work/gold"
git archive "$gold" rtl | tar -x -C "$work/gold" --strip-components=1 || exit 1
ln -s "$root/rtl" "$work/rtl"
ulimit -s unlimited

( cd "$work" && timeout -k 10 3600 eqy -j 2 -d kf_lane -f "$root/dv/eqy/kf/kf_lane.eqy" \
  > kf_lane.log 2>&1 )
rc=$?
if [ $rc -eq 0 ] && grep -q "DONE (PASS, rc=0)" "$work/kf_lane.log"; then
  echo "PASS kf_lane"
else
  echo "FAIL kf_lane (rc $rc, $work/kf_lane.log)"
  exit 1
fi
