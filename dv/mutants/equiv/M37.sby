[options]
mode prove

[engines]
abc pdr

[script]
read_verilog -formal mcd_sched_rank4.v mcd_sched_merge.v mcd_sched_arb.v mutant.v
read_verilog -formal -sv sched_arb_miter.sv
prep -top sched_arb_miter
flatten
opt -full
async2sync
opt_clean

[files]
../../../rtl/mcd_sched_rank4.v
../../../rtl/mcd_sched_merge.v
../../../rtl/mcd_sched_arb.v
../../../rtl/include/mcd_defs.vh
../../../rtl/include/mcd_sched_defs.vh
sched_arb_miter.sv
build/mutant.v
