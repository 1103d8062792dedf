`verilator_config

// units' lines are counted by their own benches
coverage_off -file "rtl/buffer/*"
coverage_off -file "rtl/common/*"
coverage_off -file "rtl/decoder/*"
coverage_off -file "rtl/encoder/*"
coverage_off -file "rtl/framer/*"
coverage_off -file "rtl/hist/*"
coverage_off -file "rtl/readout/*"
coverage_off -file "rtl/slowctrl/*"
coverage_off -file "rtl/store/*"
coverage_off -file "rtl/timing/*"
coverage_off -file "rtl/watchdog/*"
coverage_off -file "dv/*"
