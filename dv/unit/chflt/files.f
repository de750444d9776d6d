rtl/mcd_ram_1r1w.v
rtl/mcd_chflt_tree.v
rtl/mcd_chflt_round.v
rtl/mcd_chflt_aa.v
rtl/mcd_chflt_hb.v
rtl/mcd_chflt.v
rtl/sva/mcd_chflt_chk.sv
dv/unit/chflt/tb.sv
dv/unit/chflt/chflt_model.c
