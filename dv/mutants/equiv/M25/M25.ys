# =============================================================================
# M25.ys : one-row RAM wrapper, original against mutant
# =============================================================================

read_slang -G DEPTH={depth} -G WIDTH={width} --top gsv_ram_1r1w {gold}/fakeregfile_128x64.sv {gold}/fakeregfile_64x64.sv {gold}/fakeregfile_32x46.sv {gold}/gsv_ram_1r1w.sv
blackbox fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
prep -top gsv_ram_1r1w
rename gsv_ram_1r1w gold
design -stash gold
read_slang -G DEPTH={depth} -G WIDTH={width} --top gsv_ram_1r1w {gate}/fakeregfile_128x64.sv {gate}/fakeregfile_64x64.sv {gate}/fakeregfile_32x46.sv {gate}/gsv_ram_1r1w.sv
blackbox fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46
prep -top gsv_ram_1r1w
rename gsv_ram_1r1w gate
design -stash gate
design -copy-from gold -as gold gold
design -copy-from gate -as gate gate
equiv_make -blacklist /dev/null gold gate equiv
equiv_simple
equiv_induct
equiv_status -assert
