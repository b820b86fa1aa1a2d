#!/usr/bin/env bash
# yosys elaboration of every shipped build: no latch, no combinational loop,
# no undriven or multiply driven net; the clock gate is read as the library
# cell, declared here as a black box, so its latch is not counted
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

printf '(* blackbox *)\nmodule ICGx1_ASAP7_75t_R(input CLK, input ENA, input SE, output GCLK);\nendmodule\n' \
  > "$out/icg_blackbox.v"

status=0
for build in full no_tunnel no_time no_lp minimal; do
  log="$out/$build.log"
  if yosys -l "$log" -q -p "
      read_verilog -lib $out/icg_blackbox.v
      read_slang -D SYNTHESIS -D BL_ASAP7_CELLS -F rtl/bl_d2d.f --top bl_d2d ${builds[$build]}
      hierarchy -check -top bl_d2d
      proc
      opt_clean
      select -assert-none t:\$*latch*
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
