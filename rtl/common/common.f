gsv_pkg.sv
gsv_cordic_pkg.sv
fakeram7_2048x39.sv
fakeram7_256x256.sv
fakeram7_256x32.sv
fakeram7_64x256.sv
fakeregfile_128x64.sv
fakeregfile_64x64.sv
fakeregfile_32x46.sv
gsv_ram_sp.sv
gsv_ram_1r1w.sv
gsv_cordic.sv
gsv_adder_tree.sv
gsv_prefix.sv
gsv_prefix_split.sv
gsv_add_split.sv
gsv_slot_window.sv
