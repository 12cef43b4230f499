gsv_out_formal.sv
tb_out_props.sv
