rtl/mcd_rst_sync.v
dv/unit/rst_sync/tb.sv
