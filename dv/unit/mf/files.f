rtl/mcd_ram_1r1w.v
rtl/mcd_mf_coef_rom.v
rtl/mcd_mf_sin_rom.v
rtl/mcd_mf_crot.v
rtl/mcd_mf_tree.v
rtl/mcd_mf.v
rtl/sva/mcd_mf_chk.sv
dv/unit/mf/tb.sv
dv/unit/mf/mf_model.c
dv/unit/mf/mf_gen.c
