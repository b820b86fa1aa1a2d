[options]
mode prove
depth 16
multiclock on

[engines]
smtbmc yices

[script]
# SYNTHESIS hides the RTL's concurrent assertions, which read_slang cannot take here
read_slang -D SYNTHESIS -D FORMAL bl_pkg.sv bl_clock_gate.sv bl_sched_pool.sv bl_sched_stage.sv bl_sched_credit_props.sv --top bl_sched_credit_props
prep -top bl_sched_credit_props

[files]
../rtl/bl_pkg.sv
../rtl/bl_clock_gate.sv
../rtl/bl_sched_pool.sv
../rtl/bl_sched_stage.sv
bl_sched_credit_props.sv
