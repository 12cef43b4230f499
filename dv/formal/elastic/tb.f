gsv_tr_elastic_formal.sv
tb_elastic_props.sv
