#!/usr/bin/env bash
# quick generic-cell count of one unit, to compare versions of a block; the
# ASAP7 count from make synth is about 1.4 times smaller
set -euo pipefail
unit=${1:?usage: unit_cells.sh UNIT [OUTDIR]}
out=${2:-build/cells}
mkdir -p "$out"
export TMPDIR=/tmp

cat > "$out/stubs.v" <<'STUBS'
(* blackbox *)
module ICGx1_ASAP7_75t_R(input CLK, input ENA, input SE, output GCLK);
endmodule
(* blackbox *)
module fakeregfile_128x64(input rclk, input ren_in, input [6:0] raddr_in,
  output [63:0] rdata_out, input wclk, input wen_in, input [6:0] waddr_in,
  input [63:0] wdata_in, input [63:0] wmask_in);
endmodule
(* blackbox *)
module fakeram7_64x256(input clk, input ce_in, input we_in, input [5:0] addr_in,
  input [255:0] wd_in, input [255:0] w_mask_in, output [255:0] rd_out);
endmodule
STUBS

yosys -l "$out/$unit.log" -q -p "
  read_verilog -lib $out/stubs.v
  read_slang -D SYNTHESIS -D BL_ASAP7_MACROS -D BL_ASAP7_CELLS -F rtl/bl_d2d.f --top $unit
  synth -flatten -top $unit
  tee -o $out/$unit.stat stat
" > /dev/null
awk '/Number of cells|cells$/ {print; exit}' "$out/$unit.stat"
grep -E '\$_(S?DFF|DFFE|SDFFE|SDFFCE|DLATCH)[A-Z_0-9]*_' "$out/$unit.stat" \
  | awk '{n += $1} END {printf "flops %d\n", n}'
