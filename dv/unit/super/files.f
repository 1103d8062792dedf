rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_rst_vote.sv
rtl/common/bz_rst_sync.sv
rtl/encoder/bz_super_cells.sv
dv/unit/super/tb_super.sv
