rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_rst_vote.sv
rtl/encoder/bz_param_bank.sv
rtl/encoder/bz_capture_lane.sv
rtl/encoder/bz_capture_mask.sv
rtl/encoder/bz_capture.sv
rtl/encoder/bz_conv_filter.sv
rtl/encoder/bz_conv.sv
rtl/encoder/bz_dense_latent.sv
rtl/encoder/bz_dense.sv
rtl/encoder/bz_scorer.sv
rtl/encoder/bz_best_merge.sv
rtl/encoder/bz_best_select.sv
rtl/encoder/bz_best_choice.sv
rtl/encoder/bz_super_cells.sv
rtl/encoder/bz_encoder.sv
dv/unit/encoder/tb_encoder.sv
