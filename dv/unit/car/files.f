rtl/mcd_ram_1r1w.v
rtl/mcd_car_sin_rom.v
rtl/mcd_mul_booth.v
rtl/mcd_car_rot.v
rtl/mcd_car_pd.v
rtl/mcd_car_cordic.v
rtl/mcd_car_est.v
rtl/mcd_car_phasor.v
rtl/mcd_car_quad.v
rtl/mcd_car_sync.v
rtl/mcd_car_est_rom.v
rtl/mcd_car_droop_rom.v
rtl/mcd_car_word.v
rtl/mcd_car_front.v
rtl/mcd_car_lock.v
rtl/mcd_car_slip.v
rtl/mcd_car.v
rtl/sva/mcd_car_chk.sv
rtl/sva/mcd_car_est_chk.sv
dv/unit/car/tb.sv
dv/unit/car/car_model.c
dv/unit/car/car_gen.c
