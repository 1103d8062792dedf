rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/encoder/bz_param_bank.sv
rtl/decoder/bz_dec_tconv_filter.sv
rtl/decoder/bz_dec_tconv.sv
dv/unit/dec_tconv/tb_dec_tconv.sv
