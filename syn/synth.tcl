# synthesis to IHP SG13G2 cells at the slow corner, mapped for delay at the clock period
yosys -import
set lib $::env(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell/lib/sg13g2_stdcell_slow_1p08V_125C.lib
set out $::env(SYNTH_OUT)
set top $::env(SYNTH_TOP)
set syn_dir [file dirname [info script]]

# delay target from the sdc clock, in ps
set sdc [open $syn_dir/bz_top.sdc]
if {![regexp -- {-period\s+([0-9.]+)} [read $sdc] -> period]} {
  error "no clock period in bz_top.sdc"
}
close $sdc
set delay_target [expr {round($period * 1000)}]

set dont_use {sg13g2_lgcp_1 sg13g2_slgcp_1 sg13g2_sighold sg13g2_dfrbp_2}
set dont_use_args {}
foreach cell $dont_use {
  lappend dont_use_args -dont_use $cell
}

# abc sees every output loaded like a flop input and every input driven by a buf_4
set constr [open $out/abc.constr w]
puts $constr "set_driving_cell sg13g2_buf_4"
puts $constr "set_load 6.0"
close $constr

read_liberty -overwrite -setattr liberty_cell -lib $lib
source $syn_dir/macros.tcl
read_slang -f rtl/bz_top.f --top $top --keep-hierarchy
hierarchy -check -top $top

# units stay separate modules until after mapping, for the per-unit cell count; the
# front end names each instance's module <module>$<instance path>
set units {
  bz_timing bz_encoder bz_capture bz_conv bz_dense bz_scorer bz_trig_framer
  bz_weight_store bz_latency_buffer bz_readout bz_i2c_target bz_regfile bz_seu_mgr
  bz_decoder bz_dec_dense bz_dec_tconv bz_dec_error bz_dec_act_delay
}
# one weight store for the encoder's words and one for the decoder's
set instances {bz_weight_store 2}
foreach unit $units {
  if {$unit ne $top} {
    setattr -mod -set keep_hierarchy 1 "=${unit}\$*"
  }
}
if {$top eq "bz_top"} {
  foreach unit $units {
    set count [expr {[dict exists $instances $unit] ? [dict get $instances $unit] : 1}]
    select -assert-mod-count $count "=${unit}\$*"
  }
}

synth -top $top -flatten -run :fine
synth -top $top -noabc -run fine:check
chformal -remove
delete t:\$print
yosys rename -wire
opt -purge

dfflibmap -liberty $lib {*}$dont_use_args
opt
setundef -zero
abc -liberty $lib {*}$dont_use_args -constr $out/abc.constr -D $delay_target
splitnets
opt_clean -purge
hilomap -singleton -hicell sg13g2_tiehi L_HI -locell sg13g2_tielo L_LO
insbuf -buf sg13g2_buf_1 A X

tee -o $out/synth_units.txt stat -liberty $lib

setattr -mod -unset keep_hierarchy
flatten
opt_clean -purge
check -assert -mapped
tee -o $out/synth_stat.txt stat -liberty $lib

write_json $out/$top.json
write_verilog -noattr -noexpr -nohex -nodec $out/$top.v
