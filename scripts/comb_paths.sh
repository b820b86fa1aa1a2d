#!/usr/bin/env bash
# combinational paths from input to output ports of one build, for example
# scripts/comb_paths.sh full build/comb -G TUNNEL_EN=0
# i_rst_n is left out, because every ready and valid output must follow it within the cycle
set -uo pipefail
build=$1
out=$2
shift 2
mkdir -p "$out"
export TMPDIR=${TMPDIR:-/tmp}

design="$out/$build.il"
ports="$out/$build.ports.log"
paths="$out/$build.paths.log"
stops='$dff,$adff,$sdff,$dffe,$adffe,$sdffe,$sdffce,$aldff,$dlatch,$adlatch,$dffsr,$dffsre'

fail() {
  echo "comb_paths $build: FAILED, $1"
  exit 1
}

# elaborate once and list the inputs
if ! yosys -l "$ports" -p "
    read_slang -F rtl/bl_d2d.f --top bl_d2d $*
    hierarchy -check -top bl_d2d
    proc
    flatten
    memory -nomap
    write_rtlil $design
    cd bl_d2d
    log COMB_PORTS_BEGIN
    select -list i:*
    log COMB_PORTS_END
  " > /dev/null 2>&1; then
  fail "yosys did not elaborate the design (log $ports)"
fi

inputs=$(awk '/^COMB_PORTS_BEGIN$/ { on = 1; next } /^COMB_PORTS_END$/ { on = 0 } on && /^bl_d2d\// { sub(/^bl_d2d\//, ""); print }' "$ports")
[ -n "$inputs" ] || fail "no input port listed (log $ports)"
grep -qx i_clk <<< "$inputs" || fail "i_clk not among the listed inputs (log $ports)"

# one output cone per input, stopped at every storage cell
script="read_rtlil $design
cd bl_d2d
"
count=0
for input in $inputs; do
  case "$input" in i_clk|i_rst_n) continue ;; esac
  script+="log COMB_FROM $input
select -list w:$input %co*:-$stops o:* %i
"
  count=$((count + 1))
done
script+="log COMB_DONE
"

if ! yosys -l "$paths" -p "$script" > /dev/null 2>&1; then
  fail "yosys did not trace the cones (log $paths)"
fi

# every input must have its marker and every listed object must be an output
found=0
status=0
result=$(awk '
  /^COMB_FROM / { from = $2; seen++; next }
  /^COMB_DONE$/ { done = 1; next }
  from != "" && /^bl_d2d\// { name = $0; sub(/^bl_d2d\//, "", name); print "PATH " from " " name }
  END { print "SEEN " seen + 0; print "DONE " done + 0 }' "$paths")
seen=$(awk '$1 == "SEEN" { print $2 }' <<< "$result")
done_marker=$(awk '$1 == "DONE" { print $2 }' <<< "$result")
[ "$seen" = "$count" ] && [ "$done_marker" = 1 ] || fail "traced $seen of $count inputs (log $paths)"

while read -r _ from to; do
  [ -n "$from" ] || continue
  case "$to" in
    o_*) echo "comb_paths $build: combinational path from $from to $to"; found=$((found + 1)) ;;
    *) echo "comb_paths $build: unexpected object $to in the cone of $from (log $paths)"; status=1 ;;
  esac
done <<< "$(grep '^PATH ' <<< "$result")"

if [ $found -gt 0 ] || [ $status -ne 0 ]; then
  echo "comb_paths $build: FAILED, $found paths from $count inputs"
  exit 1
fi
echo "comb_paths $build: no combinational path from $count inputs"
