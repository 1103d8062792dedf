rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_secded_enc.sv
rtl/common/bz_ram_1p.sv
rtl/common/bz_rst_vote.sv
rtl/buffer/bz_latency_buffer.sv
dv/unit/buffer/tb_buffer.sv
