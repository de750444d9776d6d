[tasks]
lane1
lane2

[options]
mode prove
depth 6

[engines]
smtbmc bitwuzla

[script]
lane1: read_slang --top sched_lane_fv mcd_ram_1r1w.v mcd_sched_rank4.v mcd_sched_merge.v mcd_sched_arb.v mcd_sched.v sched_lane_fv.sv
lane2: read_slang -DSCHED_FV_TWO_LANES --top sched_lane_fv mcd_ram_1r1w.v mcd_sched_rank4.v mcd_sched_merge.v mcd_sched_arb.v mcd_sched.v sched_lane_fv.sv
prep -top sched_lane_fv
memory_map -formal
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
sched_lane_fv.sv
