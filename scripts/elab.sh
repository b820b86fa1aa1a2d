#!/usr/bin/env bash
# yosys elaboration of every shipped build: no latch outside the clock-gate
# model, no combinational loop, no undriven or multiply driven net
set -euo pipefail
out=${1:-build/elab}
mkdir -p "$out"
export TMPDIR=/tmp

declare -A builds=(
  [full]=""
  [no_tunnel]="-G TUNNEL_EN=0"
  [no_time]="-G TIME_EN=0"
  [no_lp]="-G LP_EN=0"
  [minimal]="-G TUNNEL_EN=0 -G TIME_EN=0 -G LP_EN=0"
)

status=0
for build in full no_tunnel no_time no_lp minimal; do
  log="$out/$build.log"
  if yosys -l "$log" -q -p "
      read_slang -D SYNTHESIS -F rtl/bl_d2d.f --top bl_d2d ${builds[$build]}
      hierarchy -check -top bl_d2d
      proc
      opt_clean
      select -assert-none t:\$*latch* bl_clock_gate/* %d
      check -assert
      flatten
      opt_clean
      check -assert
    " > /dev/null 2>&1; then
    echo "elab $build: clean"
  else
    echo "elab $build: FAILED (log $log)"
    grep -iE "error|warning|latch|loop|driver" "$log" | head -20
    status=1
  fi
done
exit $status
