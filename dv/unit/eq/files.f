rtl/mcd_ram_1r1w.v
rtl/mcd_mul_booth.v
rtl/mcd_eq_sat.v
rtl/mcd_eq_quant.v
rtl/mcd_eq_grad.v
rtl/mcd_eq_fir.v
rtl/mcd_eq_cma.v
rtl/mcd_eq.v
rtl/sva/mcd_eq_chk.sv
dv/unit/eq/tb.sv
dv/unit/eq/eq_model.c
