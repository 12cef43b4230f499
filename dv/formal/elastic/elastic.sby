[tasks]
p2
p4

[options]
mode prove
p2: depth 8
p4: depth 8

[engines]
smtbmc yices

[script]
p2: read_slang -DFORMAL -G P=2 -G W=8 --top gsv_tr_elastic_formal gsv_tr_elastic.sv gsv_tr_elastic_formal.sv
p4: read_slang -DFORMAL -G P=4 -G W=8 --top gsv_tr_elastic_formal gsv_tr_elastic.sv gsv_tr_elastic_formal.sv
prep -top gsv_tr_elastic_formal

[files]
../../../rtl/tr/gsv_tr_elastic.sv
gsv_tr_elastic_formal.sv
