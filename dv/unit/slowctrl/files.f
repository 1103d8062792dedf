rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_sync.sv
rtl/common/bz_rst_vote.sv
rtl/slowctrl/bz_i2c_filter.sv
rtl/slowctrl/bz_i2c_target.sv
rtl/slowctrl/bz_regfile.sv
rtl/slowctrl/bz_seu_mgr.sv
dv/unit/slowctrl/tb_slowctrl.sv
