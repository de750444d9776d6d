rtl/mcd_ddc_sin_rom.v
rtl/mcd_ddc_shift_rom.v
rtl/mcd_ddc_gain_rom.v
rtl/mcd_ddc_nco.v
rtl/mcd_ddc_mix.v
rtl/mcd_mul_booth.v
rtl/mcd_ddc_add.v
rtl/mcd_ddc_cic.v
rtl/mcd_ddc.v
rtl/mcd_ddc_gain.v
rtl/sva/mcd_ddc_chk.sv
rtl/sva/mcd_ddc_gain_chk.sv
dv/unit/ddc/ddc_ref.c
dv/unit/ddc/tb.sv
