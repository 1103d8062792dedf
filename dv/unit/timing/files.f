rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_rst_vote.sv
rtl/common/bz_rst_sync.sv
rtl/timing/bz_fc_decode.sv
rtl/timing/bz_timing.sv
dv/unit/timing/tb_timing.sv
