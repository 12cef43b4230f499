# =============================================================================
# M14.sby : timing loop miter from reset
# =============================================================================

[tasks]
prove
bmc

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 20

[engines]
prove: abc pdr
bmc: smtbmc yices

[script]
read_slang -G P=16 --top gsv_tr_loop_miter {gold}/gsv_pkg.sv {gold}/gsv_cordic_pkg.sv {gold}/gsv_cordic.sv {gold}/gsv_tr_pkg.sv {gold}/gsv_tr_loop.sv {gate}/gsv_tr_loop.sv gsv_tr_loop_miter.sv
prep -top gsv_tr_loop_miter

[files]
gsv_tr_loop_miter.sv
