rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_crc.sv
rtl/common/bz_rst_vote.sv
rtl/common/bz_rst_sync.sv
rtl/framer/bz_prbs7.sv
rtl/framer/bz_trig_framer.sv
dv/unit/framer/tb_framer.sv
