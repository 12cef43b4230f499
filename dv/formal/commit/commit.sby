[tasks]
t2_l3
t4_l6
split_t2_l12
shift_t4_l6
cover_t4_l6

[options]
~cover_t4_l6: mode prove
cover_t4_l6: mode cover
cover_t4_l6: depth 40

[engines]
~cover_t4_l6: abc pdr
cover_t4_l6: smtbmc yices

[script]
t2_l3: read_slang -DFORMAL -G P=512 -G L=3 -G M=2 --top gsv_ctrl_commit_formal gsv_pkg.sv gsv_cdc_pkg.sv gsv_ctrl_pkg.sv gsv_ctrl_commit.sv gsv_ctrl_commit_formal.sv
t4_l6: read_slang -DFORMAL -G P=256 -G L=6 -G M=3 --top gsv_ctrl_commit_formal gsv_pkg.sv gsv_cdc_pkg.sv gsv_ctrl_pkg.sv gsv_ctrl_commit.sv gsv_ctrl_commit_formal.sv
split_t2_l12: read_slang -DFORMAL -DSHIFT_STAGES -G P=512 -G L=12 -G M=6 --top gsv_ctrl_commit_formal gsv_pkg.sv gsv_cdc_pkg.sv gsv_ctrl_pkg.sv gsv_ctrl_commit.sv gsv_ctrl_commit_formal.sv
shift_t4_l6: read_slang -DFORMAL -DSHIFT_STAGES -G P=256 -G L=6 -G M=3 --top gsv_ctrl_commit_formal gsv_pkg.sv gsv_cdc_pkg.sv gsv_ctrl_pkg.sv gsv_ctrl_commit.sv gsv_ctrl_commit_formal.sv
cover_t4_l6: read_slang -DFORMAL -G P=256 -G L=6 -G M=3 --top gsv_ctrl_commit_formal gsv_pkg.sv gsv_cdc_pkg.sv gsv_ctrl_pkg.sv gsv_ctrl_commit.sv gsv_ctrl_commit_formal.sv
prep -top gsv_ctrl_commit_formal

[files]
../../../rtl/common/gsv_pkg.sv
../../../rtl/cdc/gsv_cdc_pkg.sv
../../../rtl/ctrl/gsv_ctrl_pkg.sv
../../../rtl/ctrl/gsv_ctrl_commit.sv
gsv_ctrl_commit_formal.sv
