[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal mcd_mul_booth.v mcd_ram_1r1w.v mcd_mf_sin_rom.v mcd_mf_crot.v mutant.v
read_verilog -formal -sv mf_crot_miter.sv
prep -top mf_crot_miter
flatten
memory_map
async2sync
techmap
opt -fast
setundef -zero -init
opt -full
opt_clean

[files]
../../../rtl/mcd_mul_booth.v
../../../rtl/mcd_ram_1r1w.v
../../../rtl/mcd_mf_sin_rom.v
../../../rtl/mcd_mf_crot.v
../../../rtl/include/mcd_defs.vh
../../../rtl/include/mcd_mf_defs.vh
mf_crot_miter.sv
build/mutant.v
