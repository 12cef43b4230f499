gsv_mimo_pkg.sv
gsv_adapt_rom_pkg.sv
