#!/usr/bin/env bash
# quick cell count of one unit, to compare versions of a block: generic cells
# by default, or with MAP=asap7 a mapping on the slow-corner ASAP7 libraries by
# the flow's abc speed script, which comes close to the unit's make synth count
set -euo pipefail
unit=${1:?usage: unit_cells.sh UNIT [OUTDIR]}
out=${2:-build/cells}
map=${MAP:-generic}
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

techmap_cmds=""
if [ "$map" = asap7 ]; then
  platform=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7
  libs=""
  for lib in AO_RVT_SS_nldm_211120 INVBUF_RVT_SS_nldm_220122 \
    OA_RVT_SS_nldm_211120 SEQ_RVT_SS_nldm_220123 SIMPLE_RVT_SS_nldm_211120; do
    src=$(ls "$platform/lib/NLDM/asap7sc7p5t_$lib".lib*)
    case $src in
      *.gz) gunzip -c "$src" > "$out/$lib.lib" ;;
      *) cp "$src" "$out/$lib.lib" ;;
    esac
    libs="$libs -liberty $out/$lib.lib"
  done
  dont_use="-dont_use *x1p*_ASAP7* -dont_use *xp*_ASAP7* -dont_use SDF*"
  for size in 2 3 4 5 6 8; do
    dont_use="$dont_use -dont_use ICGx$size*"
  done
  printf 'set_driving_cell BUFx2_ASAP7_75t_R\nset_load 3.898\n' > "$out/abc.constr"
  techmap_cmds="
    dfflibmap $libs $dont_use
    opt_clean -purge
    abc -script $FLOW_HOME/scripts/abc_speed.script $libs $dont_use -constr $out/abc.constr -D 2500
    opt_clean -purge
  "
elif [ "$map" != generic ]; then
  echo "unit_cells.sh: MAP must be generic or asap7" >&2
  exit 1
fi

yosys -l "$out/$unit.log" -q -p "
  read_verilog -lib $out/stubs.v
  read_slang -D SYNTHESIS -D BL_ASAP7_MACROS -D BL_ASAP7_CELLS -F rtl/bl_d2d.f --top $unit
  synth -flatten -top $unit
  $techmap_cmds
  tee -o $out/$unit.stat stat
" > /dev/null
awk '/Number of cells|cells$/ {print; exit}' "$out/$unit.stat"
grep -E '\$_(S?DFF|DFFE|SDFFE|SDFFCE|DLATCH)[A-Z_0-9]*_|DFF[A-Za-z0-9]*_ASAP7' "$out/$unit.stat" \
  | awk '{n += $1} END {printf "flops %d\n", n}'
