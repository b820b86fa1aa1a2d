#!/usr/bin/env bash
# run a unit testbench once per line of its seeds file ("seed [plusargs]"); a
# run passes only on "TEST PASSED" and exit 0. A seed listed in the known-issues
# file beside the seeds file is an expected failure and does not fail the run.
set -u
bin=$1
seeds=$2
out=$3
known="$(dirname "$seeds")/known_issues.txt"
fail=0
while read -r seed args; do
  case "$seed" in ''|'#'*) continue ;; esac
  log="$out/seed_$seed.log"
  status=FAIL
  # shellcheck disable=SC2086
  if "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 $args > "$log" 2>&1 \
     && grep -q "TEST PASSED" "$log"; then
    status=PASS
  fi
  reason=$(awk -v s="$seed" '$1 == s { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  if [ -n "$reason" ]; then
    if [ "$status" = PASS ]; then
      echo "KNOWN ISSUE NOW PASSES $(basename "$bin") seed $seed"
    else
      echo "KNOWN FAIL $(basename "$bin") seed $seed ($reason)"
    fi
  elif [ "$status" = PASS ]; then
    echo "PASS $(basename "$bin") seed $seed"
  else
    echo "FAIL $(basename "$bin") seed $seed (log $log)"
    tail -20 "$log"
    fail=1
  fi
done < "$seeds"
exit $fail
