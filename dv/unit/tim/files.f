rtl/mcd_ram_1r1w.v
rtl/mcd_mul_booth.v
rtl/mcd_tim_farrow.v
rtl/mcd_tim_loop.v
rtl/mcd_tim.v
rtl/sva/mcd_tim_chk.sv
dv/unit/tim/tb.sv
dv/unit/tim/tim_model.c
