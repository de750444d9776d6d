rtl/mcd_rst_sync.v
rtl/mcd_ram_1r1w.v
rtl/mcd_ctl.v
rtl/mcd_ctl_regs.v
rtl/mcd_ctl_adm.v
rtl/mcd_ctl_cls.v
rtl/mcd_ctl_tok.v
rtl/mcd_ctl_stat.v
rtl/sva/mcd_ctl_chk.sv
// The bench's checks loop over every channel around inlined APB tasks, and
// unrolled at 32 channels they made the C++ of the large build 366 MB.
--unroll-count 4
-Idv/unit/ctl
dv/unit/ctl/tb.sv
