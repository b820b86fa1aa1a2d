#!/usr/bin/env bash
# run a unit testbench once per seed; a seed passes only on "TEST PASSED" and exit 0
set -u
bin=$1
seeds=$2
out=$3
fail=0
for seed in $(grep -v '^#' "$seeds"); do
  log="$out/seed_$seed.log"
  if "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 > "$log" 2>&1 \
     && grep -q "TEST PASSED" "$log"; then
    echo "PASS $(basename "$bin") seed $seed"
  else
    echo "FAIL $(basename "$bin") seed $seed (log $log)"
    tail -20 "$log"
    fail=1
  fi
done
exit $fail
