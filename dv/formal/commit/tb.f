../../../rtl/cdc/gsv_cdc_pkg.sv
../../../rtl/ctrl/gsv_ctrl_pkg.sv
../../../rtl/ctrl/gsv_ctrl_commit.sv
gsv_ctrl_commit_formal.sv
tb_commit_props.sv
