[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal mcd_mul_booth.v mcd_ram_1r1w.v mcd_tim_farrow.v mcd_tim_loop.v mcd_tim.v mutant.v
read_verilog -formal -sv tim_miter.sv
prep -top tim_miter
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
../../../rtl/mcd_tim_farrow.v
../../../rtl/mcd_tim_loop.v
../../../rtl/mcd_tim.v
../../../rtl/include/mcd_defs.vh
../../../rtl/include/mcd_regs.vh
../../../rtl/include/mcd_tim_defs.vh
tim_miter.sv
build/M33src/mutant.v
