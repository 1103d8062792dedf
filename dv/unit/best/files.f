rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_rst_vote.sv
rtl/common/bz_rst_sync.sv
rtl/encoder/bz_best_merge.sv
rtl/encoder/bz_best_select.sv
rtl/encoder/bz_best_choice.sv
dv/unit/best/tb_best.sv
