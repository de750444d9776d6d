[tasks]
bmc
mix11

[options]
bmc: mode bmc
bmc: depth 15
mix11: mode bmc
mix11: depth 20

[engines]
bmc: abc bmc3
mix11: abc bmc3

[script]
read_verilog -formal mcd_ram_1r1w.v mcd_sched_rank4.v mcd_sched_merge.v mcd_sched_arb.v mcd_sched.v
bmc: read_verilog -formal -sv sched_fv.sv
mix11: read_verilog -formal -sv -DSCHED_FV_MIX11 sched_fv.sv
prep -top sched_fv
flatten
opt -full
memory_map -formal
techmap
opt -fast
# the ram wrapper returns x on a read that meets a write, make it any value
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
sched_fv.sv
