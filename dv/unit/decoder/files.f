rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_rst_vote.sv
rtl/encoder/bz_param_bank.sv
rtl/decoder/bz_dec_dense_group.sv
rtl/decoder/bz_dec_dense.sv
rtl/decoder/bz_dec_tconv_filter.sv
rtl/decoder/bz_dec_tconv.sv
rtl/decoder/bz_dec_act_delay.sv
rtl/decoder/bz_dec_error.sv
rtl/decoder/bz_decoder.sv
dv/unit/decoder/tb_decoder.sv
