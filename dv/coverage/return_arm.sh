#!/usr/bin/env bash
# smallest case of the Verilator 5.052 fault that loses the count of an if arm ending in a
# return, with the same arm written with one return beside it
set -eu
cd "$(dirname "$0")/../.."
dir=${BUILD:-build}/coverage/return_arm
rm -rf "$dir"
mkdir -p "$dir"
verilator --binary --timing --coverage-line -j 2 dv/coverage/return_arm.sv \
  --top-module return_arm --Mdir "$dir" -o sim > "$dir/build.log" 2>&1
(cd "$dir" && ./sim > run.log)
grep 'in-range calls' "$dir/run.log"

# if arms of both functions, by source line
for line in 12 22; do
  count=$(tr '\001\002' '|=' < "$dir/coverage.dat" |
    grep "|l=$line|.*|t=branch|.*|o=if|" | sed -E "s/.*' ([0-9]+)$/\1/")
  printf 'if arm at line %s counted %s\n' "$line" "${count:-missing}"
done
