[tasks]
bmc

[options]
mode bmc
depth 12

[engines]
abc bmc3

[script]
read_slang --top sched_bound_fv mcd_ram_1r1w.v mcd_sched_rank4.v mcd_sched_merge.v mcd_sched_arb.v mcd_sched.v sched_bound_fv.sv
prep -top sched_bound_fv
memory_map -formal
opt -fast
flatten
setundef -anyseq
opt_clean

[files]
../../../rtl/include/mcd_defs.vh
../../../rtl/include/mcd_sched_defs.vh
../../../rtl/include/mcd_sched_depth.vh
../../../rtl/mcd_ram_1r1w.v
../../../rtl/mcd_sched_rank4.v
../../../rtl/mcd_sched_merge.v
../../../rtl/mcd_sched_arb.v
../../../rtl/mcd_sched.v
sched_bound_fv.sv
