#!/usr/bin/env bash
# run top-level tests listed as "NAME SEED [plusargs]"; a test passes only on exit 0 and "TEST PASSED".
# a test in the known-issues list ("NAME | MESSAGE | REASON") is a known failure only if it ends
# normally with "TEST FAILED", every ERROR line is MESSAGE (an extended regular expression that
# must match the whole text after "ERROR cycle N: ") and no other error or assertion is printed
set -u
bin=$1
list=$2
known=$3
out=$4
only=${5:-}
jobs=${TOP_JOBS:-2}
limit=${TOP_TIMEOUT:-600}

mkdir -p "$out"
: > "$out/results.txt"
: > "$out/summary.txt"

if [ ! -x "$bin" ]; then
  echo "FAIL no testbench binary at $bin"
  exit 1
fi
if [ -f "$known" ] && awk -F ' [|] ' '$0 !~ /^#/ && NF && (NF != 3 || $2 == "" || $3 == "")' "$known" | grep -q .; then
  echo "FAIL $known has a line that is not 'NAME | MESSAGE | REASON'"
  exit 1
fi

run_one() {
  local name=$1 seed=$2
  shift 2
  local log="$out/${name}_${seed}.log"
  local status=FAIL code=0
  timeout "$limit" "$bin" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
    +verilator+rand+reset+2 "$@" > "$log" 2>&1 || code=$?
  if [ $code -eq 0 ] && grep -q "^TEST PASSED" "$log"; then
    status=PASS
  fi
  echo "$status $name $seed $code" > "$out/${name}_${seed}.status"
}

# the expected failure of a known issue and nothing else
expected_failure() {
  local log=$1 code=$2 message=$3
  [ "$code" -eq 0 ] || return 1
  MESSAGE="^($message)\$" awk '
    /^ERROR cycle [0-9]+: / {
      text = $0
      sub(/^ERROR cycle [0-9]+: /, "", text)
      if (text ~ ENVIRON["MESSAGE"]) matched++
      else other++
      next
    }
    /ERROR|%Error|%Fatal|[Aa]ssertion/ { other++; next }
    /^test .* ended at cycle [0-9]+ with [0-9]+ errors$/ { counted = $(NF - 1) + 0; ended = NR; next }
    /^TEST FAILED$/ && ended == NR - 1 { failed = 1 }
    END { exit !(failed && matched > 0 && other == 0 && counted == matched) }' "$log"
}

# expected message and reason of a known issue
known_field() {
  awk -v name="$1" -v field="$2" -F ' [|] ' '$1 == name && NF == 3 { print $field; exit }' "$known" 2>/dev/null
}

selected=()
while read -r name seed args; do
  case "$name" in ''|'#'*) continue ;; esac
  if [ -n "$only" ] && ! grep -qw -- "$name" <<< "$only"; then continue; fi
  selected+=("$name $seed $args")
done < "$list"

for name in $only; do
  if ! grep -q "^$name " "$list"; then
    echo "FAIL $name is not in $list"
    echo "FAIL $name" >> "$out/summary.txt"
  fi
done

for entry in "${selected[@]}"; do
  read -r name seed args <<< "$entry"
  rm -f "$out/${name}_${seed}.status"
  # shellcheck disable=SC2086
  run_one "$name" "$seed" $args &
  while [ "$(jobs -rp | wc -l)" -ge "$jobs" ]; do wait -n; done
done
wait

fail=0
grep -q '^FAIL' "$out/summary.txt" && fail=1
for entry in "${selected[@]}"; do
  read -r name seed args <<< "$entry"
  log="$out/${name}_${seed}.log"
  status=FAIL
  code=1
  [ -f "$out/${name}_${seed}.status" ] && read -r status _ _ code < "$out/${name}_${seed}.status"
  grep '^RESULT ' "$log" 2>/dev/null | sed "s/^RESULT /RESULT $name /" >> "$out/results.txt"
  message=$(known_field "$name" 2)
  reason=$(known_field "$name" 3)
  if [ "$status" = PASS ]; then
    if [ -n "$reason" ]; then line="KNOWN ISSUE NOW PASSES $name seed $seed"
    else line="PASS $name seed $seed"; fi
  elif [ -n "$reason" ] && expected_failure "$log" "$code" "$message"; then
    line="KNOWN FAIL $name seed $seed ($reason)"
  else
    line="FAIL $name seed $seed (log $log)"
    [ -n "$reason" ] && line="$line, not the expected failure of a known issue"
    [ "$code" -eq 124 ] && line="$line, time-out after $limit s"
    fail=1
  fi
  echo "$line" | tee -a "$out/summary.txt"
  if [[ $line == FAIL* ]]; then
    MESSAGE="^($message)\$" awk '
      /ERROR|%Error|%Fatal|[Aa]ssertion/ {
        text = $0
        sub(/^ERROR cycle [0-9]+: /, "", text)
        if (ENVIRON["MESSAGE"] == "^()$" || text !~ ENVIRON["MESSAGE"]) print "    " $0
      }' "$log" 2>/dev/null | head -5
  fi
done
exit $fail
