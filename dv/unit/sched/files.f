rtl/mcd_ram_1r1w.v
rtl/mcd_sched_rank4.v
rtl/mcd_sched_merge.v
rtl/mcd_sched_arb.v
rtl/mcd_sched.v
rtl/sva/mcd_sched_chk.sv
dv/unit/sched/tb.sv
