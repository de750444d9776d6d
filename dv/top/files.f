-f rtl/mcd.f
rtl/sva/mcd_car_chk.sv
rtl/sva/mcd_car_est_chk.sv
rtl/sva/mcd_chflt_chk.sv
rtl/sva/mcd_ctl_chk.sv
rtl/sva/mcd_ddc_chk.sv
rtl/sva/mcd_ddc_gain_chk.sv
rtl/sva/mcd_demap_chk.sv
rtl/sva/mcd_eq_chk.sv
rtl/sva/mcd_in_chk.sv
rtl/sva/mcd_mf_chk.sv
rtl/sva/mcd_out_chk.sv
rtl/sva/mcd_sched_chk.sv
rtl/sva/mcd_tim_chk.sv
dv/top/tb.sv
dv/model/mcd_cfg.c
dv/model/mcd_gen.c
dv/model/mcd_chain.c
dv/model/mcd_dpi.c
