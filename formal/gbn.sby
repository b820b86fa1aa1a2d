[tasks]
safety
progress

[options]
safety: mode prove
progress: mode bmc
progress: depth 36

[engines]
safety: abc pdr
progress: abc bmc3

[script]
# SYNTHESIS hides the RTL's concurrent assertions, which read_slang cannot take here
safety: read_slang -D SYNTHESIS -D FORMAL bl_pkg.sv bl_ram_1rw.sv bl_flit_tx_replay.sv bl_gbn_props.sv --top bl_gbn_props
progress: read_slang -D SYNTHESIS -D FORMAL -D GBN_PROGRESS bl_pkg.sv bl_ram_1rw.sv bl_flit_tx_replay.sv bl_gbn_props.sv --top bl_gbn_props
prep -top bl_gbn_props

[files]
../rtl/bl_pkg.sv
../rtl/bl_ram_1rw.sv
../rtl/bl_flit_tx_replay.sv
bl_gbn_props.sv
