[options]
mode prove

[engines]
abc pdr

[script]
# SYNTHESIS hides the RTL's concurrent assertions, which read_slang cannot take here
read_slang -D SYNTHESIS -D FORMAL bl_pkg.sv bl_segbuf_rd_alloc.sv bl_rd_alloc_props.sv --top bl_rd_alloc_props
prep -top bl_rd_alloc_props

[files]
../rtl/bl_pkg.sv
../rtl/bl_segbuf_rd_alloc.sv
bl_rd_alloc_props.sv
