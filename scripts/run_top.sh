#!/usr/bin/env bash
# run top-level tests listed as "NAME SEED [plusargs]"; a test passes only on exit 0 and "TEST PASSED"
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

run_one() {
  local name=$1 seed=$2
  shift 2
  local log="$out/${name}_${seed}.log"
  local status=FAIL
  if timeout "$limit" "$bin" +test="$name" +seed="$seed" +verilator+seed+"$seed" \
       +verilator+rand+reset+2 "$@" > "$log" 2>&1 && grep -q "^TEST PASSED" "$log"; then
    status=PASS
  fi
  echo "$status $name $seed" > "$out/${name}_${seed}.status"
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
  [ -f "$out/${name}_${seed}.status" ] && read -r status _ < "$out/${name}_${seed}.status"
  grep '^RESULT ' "$log" 2>/dev/null | sed "s/^RESULT /RESULT $name /" >> "$out/results.txt"
  reason=$(awk -v n="$name" '$1 == n { $1 = ""; sub(/^ /, ""); print; exit }' "$known" 2>/dev/null)
  if [ -n "$reason" ]; then
    if [ "$status" = PASS ]; then line="KNOWN ISSUE NOW PASSES $name seed $seed"
    else line="KNOWN FAIL $name seed $seed ($reason)"; fi
  elif [ "$status" = PASS ]; then
    line="PASS $name seed $seed"
  else
    line="FAIL $name seed $seed (log $log)"
    fail=1
  fi
  echo "$line" | tee -a "$out/summary.txt"
  if [ "$status" != PASS ] && [ -z "$reason" ]; then
    grep -m 5 '^ERROR\|%Error' "$log" 2>/dev/null | sed 's/^/    /'
  fi
done
exit $fail
