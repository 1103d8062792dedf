# scrub round bound of the encoder's store at full size, unbounded by k-induction
# the golden SRAM macros are black boxes, so their read data is free
[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
tcl macros.tcl
read_slang bz_pkg.sv bz_tmr_reg.sv bz_par_reg.sv bz_secded_enc.sv bz_secded_dec.sv bz_ram_1p.sv bz_rst_vote.sv bz_store_port.sv bz_store_queue.sv bz_store_marks.sv bz_store_sweep.sv bz_weight_store.sv bz_scrub_check.sv formal_scrub.sv --top formal_scrub
prep -top formal_scrub
cutpoint -blackbox
async2sync

[files]
../../syn/macros.tcl
../../rtl/common/bz_pkg.sv
../../rtl/common/bz_tmr_reg.sv
../../rtl/common/bz_par_reg.sv
../../rtl/common/bz_secded_enc.sv
../../rtl/common/bz_secded_dec.sv
../../rtl/common/bz_ram_1p.sv
../../rtl/common/bz_rst_vote.sv
../../rtl/store/bz_store_port.sv
../../rtl/store/bz_store_queue.sv
../../rtl/store/bz_store_marks.sv
../../rtl/store/bz_store_sweep.sv
../../rtl/store/bz_weight_store.sv
bz_scrub_check.sv
formal_scrub.sv
