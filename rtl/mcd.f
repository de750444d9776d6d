rtl/mcd_car_word.v
rtl/mcd_car_front.v
rtl/mcd_car_lock.v
rtl/mcd_car_slip.v
rtl/mcd_car.v
rtl/mcd_car_est_rom.v
rtl/mcd_car_droop_rom.v
rtl/mcd_car_sync.v
rtl/mcd_car_phasor.v
rtl/mcd_car_quad.v
rtl/mcd_car_est.v
rtl/mcd_car_cordic.v
rtl/mcd_car_pd.v
rtl/mcd_car_rot.v
rtl/mcd_car_sin_rom.v
rtl/mcd_chflt.v
rtl/mcd_chflt_aa.v
rtl/mcd_mul_booth.v
rtl/mcd_chflt_hb.v
rtl/mcd_chflt_round.v
rtl/mcd_chflt_tree.v
rtl/mcd_ctl.v
rtl/mcd_ctl_adm.v
rtl/mcd_ctl_cls.v
rtl/mcd_ctl_regs.v
rtl/mcd_ctl_stat.v
rtl/mcd_ctl_tok.v
rtl/mcd_ddc_add.v
rtl/mcd_ddc.v
rtl/mcd_ddc_cic.v
rtl/mcd_ddc_gain.v
rtl/mcd_ddc_gain_rom.v
rtl/mcd_ddc_mix.v
rtl/mcd_ddc_nco.v
rtl/mcd_ddc_shift_rom.v
rtl/mcd_ddc_sin_rom.v
rtl/mcd_demap.v
rtl/mcd_demap_cmul.v
rtl/mcd_demap_est.v
rtl/mcd_demap_log_rom.v
rtl/mcd_demap_recip_rom.v
rtl/mcd_demap_sq.v
rtl/mcd_eq.v
rtl/mcd_eq_cma.v
rtl/mcd_eq_fir.v
rtl/mcd_eq_grad.v
rtl/mcd_eq_quant.v
rtl/mcd_eq_sat.v
rtl/mcd_in.v
rtl/mcd_mf.v
rtl/mcd_mf_coef_rom.v
rtl/mcd_mf_crot.v
rtl/mcd_mf_sin_rom.v
rtl/mcd_mf_tree.v
rtl/mcd_out.v
rtl/mcd_ram_1r1w.v
rtl/mcd_rst_sync.v
rtl/mcd_sched.v
rtl/mcd_sched_arb.v
rtl/mcd_sched_merge.v
rtl/mcd_sched_rank4.v
rtl/mcd_tim.v
rtl/mcd_tim_farrow.v
rtl/mcd_tim_loop.v
rtl/mcd_top.v
