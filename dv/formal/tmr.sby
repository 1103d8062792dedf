[options]
mode prove

[engines]
abc pdr

[script]
read_slang -D FORMAL bz_pkg.sv bz_tmr_reg.sv formal_tmr.sv --top formal_tmr
prep -top formal_tmr
async2sync

[files]
../../rtl/common/bz_pkg.sv
../../rtl/common/bz_tmr_reg.sv
formal_tmr.sv
