rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_secded_enc.sv
rtl/common/bz_secded_dec.sv
rtl/common/bz_rst_vote.sv
rtl/common/bz_rst_sync.sv
rtl/hist/bz_score_hist.sv
dv/unit/hist/tb_hist.sv
