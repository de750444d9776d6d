rtl/mcd_mul_booth.v
rtl/mcd_in.v
rtl/sva/mcd_in_chk.sv
dv/unit/in/in_ref.c
dv/unit/in/tb.sv
