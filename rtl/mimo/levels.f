gsv_adapt_rom_pkg.sv
