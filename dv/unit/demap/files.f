rtl/mcd_ram_1r1w.v
rtl/mcd_demap_log_rom.v
rtl/mcd_demap_recip_rom.v
rtl/mcd_demap_cmul.v
rtl/mcd_demap_sq.v
rtl/mcd_demap_est.v
rtl/mcd_demap.v
rtl/sva/mcd_demap_chk.sv
dv/unit/demap/tb.sv
dv/unit/demap/demap_model.c
dv/unit/demap/demap_gen.c
