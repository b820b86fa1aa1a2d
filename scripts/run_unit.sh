#!/usr/bin/env bash
# run a unit testbench once per line of its seeds file ("seed [plusargs]"); a
# run passes only on "TEST PASSED" and exit 0. A seed in the known-issues file
# beside the seeds file ("SEED | MESSAGE | REASON") is a known failure only if
# the testbench ends with "TEST FAILED with N errors", every ERROR line is
# MESSAGE (an extended regular expression that must match the whole text after
# "ERROR cycle N: ") and no other error or assertion is printed.
set -u
bin=$1
seeds=$2
out=$3
known="$(dirname "$seeds")/known_issues.txt"
limit=${UNIT_TIMEOUT:-600}
fail=0

if [ -f "$known" ] && awk -F ' [|] ' '$0 !~ /^#/ && NF && (NF != 3 || $2 == "" || $3 == "")' "$known" | grep -q .; then
  echo "FAIL $known has a line that is not 'SEED | MESSAGE | REASON'"
  exit 1
fi

known_field() {
  awk -v seed="$1" -v field="$2" -F ' [|] ' '$1 == seed && NF == 3 { print $field; exit }' "$known" 2>/dev/null
}

# error and assertion lines that are not the expected message
unexpected() {
  MESSAGE="^($2)\$" awk '
    /^ERROR cycle [0-9]+: / {
      text = $0
      sub(/^ERROR cycle [0-9]+: /, "", text)
      if (ENVIRON["MESSAGE"] != "^()$" && text ~ ENVIRON["MESSAGE"]) next
    }
    /(^|: )TEST FAILED with [0-9]+ errors$/ { ended = NR; next }
    ended == NR - 1 && /^%Error: .*: Verilog \$stop$/ { next }
    /ERROR|%Error|%Fatal|[Aa]ssertion/ { print "    " $0 }' "$1" | head -5
}

# the testbench's own failing end, reached with the expected errors only. its
# $fatal prints an assertion line followed by the $stop of the same line
expected_failure() {
  local log=$1 code=$2 message=$3
  [ "$code" -ne 124 ] || return 1
  MESSAGE="^($message)\$" awk '
    /^ERROR cycle [0-9]+: / {
      text = $0
      sub(/^ERROR cycle [0-9]+: /, "", text)
      if (text ~ ENVIRON["MESSAGE"]) matched++
      else other++
      next
    }
    /(^|: )TEST FAILED with [0-9]+ errors$/ && !ended {
      counted = $(NF - 1) + 0
      ended = NR
      fatal = /%Fatal: /
      next
    }
    fatal && ended == NR - 1 && /^%Error: .*: Verilog \$stop$/ { next }
    /ERROR|%Error|%Fatal|[Aa]ssertion/ { other++ }
    END { exit !(ended && matched > 0 && other == 0 && counted == matched) }' "$log"
}

while read -r seed args; do
  case "$seed" in ''|'#'*) continue ;; esac
  log="$out/seed_$seed.log"
  status=FAIL
  code=0
  # shellcheck disable=SC2086
  timeout "$limit" "$bin" +seed="$seed" +verilator+seed+"$seed" +verilator+rand+reset+2 $args > "$log" 2>&1 \
    || code=$?
  if [ $code -eq 0 ] && grep -q "TEST PASSED" "$log"; then
    status=PASS
  fi
  message=$(known_field "$seed" 2)
  reason=$(known_field "$seed" 3)
  if [ "$status" = PASS ]; then
    if [ -n "$reason" ]; then
      echo "KNOWN ISSUE NOW PASSES $(basename "$bin") seed $seed"
    else
      echo "PASS $(basename "$bin") seed $seed"
    fi
  elif [ -n "$reason" ] && expected_failure "$log" "$code" "$message"; then
    echo "KNOWN FAIL $(basename "$bin") seed $seed ($reason)"
  else
    line="FAIL $(basename "$bin") seed $seed (log $log)"
    [ -n "$reason" ] && line="$line, not the expected failure of a known issue"
    [ $code -eq 124 ] && line="$line, time-out after $limit s"
    echo "$line"
    if [ -n "$reason" ]; then
      unexpected "$log" "$message"
    else
      tail -20 "$log"
    fi
    fail=1
  fi
done < "$seeds"
exit $fail
