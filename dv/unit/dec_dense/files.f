rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_rst_vote.sv
rtl/encoder/bz_param_bank.sv
rtl/decoder/bz_dec_dense_group.sv
rtl/decoder/bz_dec_dense.sv
dv/unit/dec_dense/tb_dec_dense.sv
