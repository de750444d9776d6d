rtl/mcd_ram_1r1w.v
rtl/mcd_out.v
rtl/sva/mcd_out_chk.sv
dv/unit/out/tb.sv
