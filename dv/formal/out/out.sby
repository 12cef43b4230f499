[tasks]
stream_p2
handshake_p2
cover_p2

[options]
stream_p2: mode bmc
stream_p2: depth 21
handshake_p2: mode prove
cover_p2: mode cover
cover_p2: depth 21

[engines]
stream_p2: abc bmc3
handshake_p2: abc pdr
cover_p2: smtbmc yices

[script]
stream_p2: read_slang -DFORMAL -DNO_HANDSHAKE -G P=2 --top gsv_out_formal gsv_pkg.sv gsv_back_pkg.sv gsv_prefix.sv gsv_ram_1r1w.sv gsv_out_pack.sv gsv_out_fifo.sv gsv_out.sv gsv_out_formal.sv
handshake_p2: read_slang -DFORMAL -DNO_STREAM -G P=2 --top gsv_out_formal gsv_pkg.sv gsv_back_pkg.sv gsv_prefix.sv gsv_ram_1r1w.sv gsv_out_pack.sv gsv_out_fifo.sv gsv_out.sv gsv_out_formal.sv
cover_p2: read_slang -DFORMAL -DNO_HANDSHAKE -G P=2 --top gsv_out_formal gsv_pkg.sv gsv_back_pkg.sv gsv_prefix.sv gsv_ram_1r1w.sv gsv_out_pack.sv gsv_out_fifo.sv gsv_out.sv gsv_out_formal.sv
prep -top gsv_out_formal

[files]
../../../rtl/common/gsv_pkg.sv
../../../rtl/back/gsv_back_pkg.sv
../../../rtl/common/gsv_prefix.sv
../../../rtl/common/gsv_ram_1r1w.sv
../../../rtl/back/gsv_out_pack.sv
../../../rtl/back/gsv_out_fifo.sv
../../../rtl/back/gsv_out.sv
gsv_out_formal.sv
