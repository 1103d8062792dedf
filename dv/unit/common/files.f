rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_secded_enc.sv
rtl/common/bz_secded_dec.sv
rtl/common/bz_crc.sv
rtl/common/bz_ram_1p.sv
rtl/common/bz_sync.sv
rtl/common/bz_rst_sync.sv
rtl/common/bz_rst_vote.sv
rtl/encoder/bz_param_bank.sv
dv/unit/common/tb_common.sv
