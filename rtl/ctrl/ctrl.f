gsv_ctrl_pkg.sv
gsv_ctrl_apb.sv
gsv_ctrl_capture.sv
gsv_ctrl_irq.sv
gsv_ctrl_rdmux.sv
gsv_ctrl_regs.sv
gsv_ctrl_commit.sv
gsv_ctrl_los.sv
gsv_ctrl_seq.sv
gsv_ctrl.sv
