# =============================================================================
# M08.sby : slot alignment miter from reset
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
read_slang -G P=16 -G LAG=64 -G W=36 -G BEAT_W=1153 --top gsv_cpe_align_miter {gold}/gsv_slot_window.sv {gold}/gsv_cpe_align.sv {gate}/gsv_cpe_align.sv gsv_cpe_align_miter.sv
prep -top gsv_cpe_align_miter

[files]
gsv_cpe_align_miter.sv
