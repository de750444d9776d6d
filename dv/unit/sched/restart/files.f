rtl/mcd_ram_1r1w.v
rtl/mcd_sched_rank4.v
rtl/mcd_sched_merge.v
rtl/mcd_sched_arb.v
rtl/mcd_sched.v
rtl/mcd_ddc_sin_rom.v
rtl/mcd_ddc_shift_rom.v
rtl/mcd_ddc_nco.v
rtl/mcd_ddc_mix.v
rtl/mcd_mul_booth.v
rtl/mcd_ddc_add.v
rtl/mcd_ddc_cic.v
rtl/mcd_ddc.v
rtl/mcd_out.v
rtl/sva/mcd_sched_chk.sv
rtl/sva/mcd_ddc_chk.sv
rtl/sva/mcd_out_chk.sv
dv/unit/sched/restart/tb.sv
