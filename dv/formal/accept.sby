# accept controller against the reference model in bz_accept_check, unbounded by k-induction
# bitwuzla is used because yices does not finish the induction step
[options]
mode prove
depth 2

[engines]
smtbmc bitwuzla

[script]
read_slang bz_pkg.sv bz_tmr_reg.sv bz_rst_vote.sv bz_accept_ctrl.sv bz_accept_check.sv formal_accept.sv --top formal_accept
prep -top formal_accept
async2sync

[files]
../../rtl/common/bz_pkg.sv
../../rtl/common/bz_tmr_reg.sv
../../rtl/common/bz_rst_vote.sv
../../rtl/readout/bz_accept_ctrl.sv
bz_accept_check.sv
formal_accept.sv
