-f rtl/common.f
rtl/timing/bz_fc_decode.sv
rtl/timing/bz_timing.sv
rtl/encoder/bz_capture.sv
rtl/encoder/bz_capture_lane.sv
rtl/encoder/bz_capture_mask.sv
rtl/encoder/bz_conv_filter.sv
rtl/encoder/bz_conv.sv
rtl/encoder/bz_dense_latent.sv
rtl/encoder/bz_dense.sv
rtl/encoder/bz_best_merge.sv
rtl/encoder/bz_best_select.sv
rtl/encoder/bz_best_choice.sv
rtl/encoder/bz_super_cells.sv
rtl/encoder/bz_encoder.sv
rtl/encoder/bz_param_bank.sv
rtl/encoder/bz_scorer.sv
rtl/decoder/bz_dec_dense_group.sv
rtl/decoder/bz_dec_dense.sv
rtl/decoder/bz_dec_tconv_filter.sv
rtl/decoder/bz_dec_tconv.sv
rtl/decoder/bz_dec_act_delay.sv
rtl/decoder/bz_dec_error.sv
rtl/decoder/bz_decoder.sv
rtl/framer/bz_prbs7.sv
rtl/framer/bz_trig_framer.sv
rtl/store/bz_store_port.sv
rtl/store/bz_store_queue.sv
rtl/store/bz_store_marks.sv
rtl/store/bz_store_sweep.sv
rtl/store/bz_weight_store.sv
rtl/buffer/bz_latency_buffer.sv
rtl/readout/bz_accept_ctrl.sv
rtl/readout/bz_derand.sv
rtl/readout/bz_readout.sv
rtl/readout/bz_serializer.sv
rtl/slowctrl/bz_i2c_filter.sv
rtl/slowctrl/bz_i2c_target.sv
rtl/slowctrl/bz_regfile.sv
rtl/slowctrl/bz_seu_mgr.sv
rtl/hist/bz_score_hist.sv
rtl/watchdog/bz_wd_monitor.sv
rtl/watchdog/bz_watchdog.sv
rtl/top/bz_top.sv
