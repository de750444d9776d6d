rtl/mcd_ram_1r1w.v
rtl/mcd_rst_sync.v
rtl/mcd_in.v
rtl/mcd_ddc.v
rtl/mcd_ddc_gain.v
rtl/mcd_sched.v
rtl/mcd_chflt.v
rtl/mcd_tim.v
rtl/mcd_mf.v
rtl/mcd_eq.v
rtl/mcd_car.v
rtl/mcd_demap.v
rtl/mcd_out.v
rtl/mcd_ctl.v
rtl/mcd_top.v
