rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/encoder/bz_capture_mask.sv
dv/unit/mask/tb_mask.sv
