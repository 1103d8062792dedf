rtl/common/bz_pkg.sv
rtl/common/bz_tmr_reg.sv
rtl/common/bz_par_reg.sv
rtl/common/bz_secded_enc.sv
rtl/common/bz_secded_dec.sv
rtl/common/bz_ram_1p.sv
rtl/common/bz_rst_vote.sv
rtl/store/bz_store_port.sv
rtl/store/bz_store_queue.sv
rtl/store/bz_store_marks.sv
rtl/store/bz_store_sweep.sv
rtl/store/bz_weight_store.sv
dv/formal/bz_scrub_check.sv
dv/unit/store/tb_store_bench.sv
dv/unit/store/tb_store.sv
