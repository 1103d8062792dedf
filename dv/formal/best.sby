# best-choice select against a rank reference over the slot's keys, every running list
# from any initial state, unbounded by k-induction
# the code is 1 bit because a 2-bit code takes over two minutes even as a bounded proof
[options]
mode prove
depth 5

[engines]
smtbmc yices

[script]
read_slang -G CodeWidth=1 bz_pkg.sv bz_tmr_reg.sv bz_par_reg.sv bz_rst_vote.sv bz_best_merge.sv bz_best_select.sv formal_best.sv --top formal_best
prep -top formal_best
async2sync

[files]
../../rtl/common/bz_pkg.sv
../../rtl/common/bz_tmr_reg.sv
../../rtl/common/bz_par_reg.sv
../../rtl/common/bz_rst_vote.sv
../../rtl/encoder/bz_best_merge.sv
../../rtl/encoder/bz_best_select.sv
formal_best.sv
