rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/encoder/bz_param_bank.sv
rtl/encoder/bz_capture_lane.sv
rtl/encoder/bz_capture_mask.sv
rtl/encoder/bz_capture.sv
dv/unit/capture/tb_capture.sv
