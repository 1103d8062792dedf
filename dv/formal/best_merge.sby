# the merge of bz_best_select at the full 10-bit code and every list length it is used
# with, against a rank reference; combinational, so the proof is complete at depth 1
# bitwuzla is used because yices takes three times as long
[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang bz_pkg.sv bz_best_merge.sv formal_best_merge.sv --top formal_best_merge
prep -top formal_best_merge

[files]
../../rtl/common/bz_pkg.sv
../../rtl/encoder/bz_best_merge.sv
formal_best_merge.sv
