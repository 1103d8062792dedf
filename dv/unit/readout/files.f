rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_secded_enc.sv
rtl/common/bz_secded_dec.sv
rtl/common/bz_crc.sv
rtl/common/bz_ram_1p.sv
rtl/common/bz_rst_vote.sv
rtl/buffer/bz_latency_buffer.sv
rtl/readout/bz_accept_ctrl.sv
rtl/readout/bz_derand.sv
rtl/readout/bz_serializer.sv
rtl/readout/bz_readout.sv
dv/formal/bz_accept_check.sv
dv/unit/readout/tb_readout.sv
