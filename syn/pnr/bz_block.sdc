create_clock -name clk -period 15.625 [get_ports clk_i]
set period [get_property [get_clocks clk] period]
set block $::env(DESIGN_NAME)

# port budgets between units
# Every internal interface is registered on at least one side, so a path crossing a unit
# boundary is split between the two units and the wire across the top level. An input
# driven straight from a register of the neighbouring unit arrives after that register's
# clock-to-output and the top-level wire. An output caught straight by a register of the
# neighbour leaves it the wire and the setup time. Where both sides have logic between
# the registers, each side gets half the period.
set registered_arrival [expr {0.2 * $period}]
set registered_capture [expr {0.2 * $period}]
set shared_budget [expr {0.5 * $period}]

# hold at the boundary
# The neighbour's fastest clock-to-output is the earliest an input can change, and an
# output must stay until the neighbour's hold time has passed. The neighbour's clock
# latency is not counted, so input hold is checked against a launch without latency.
set earliest_arrival 0.2
set neighbour_hold 0.2

# ports that do not follow the defaults, inputs from registers and outputs into logic
set shared_inputs {}
set registered_outputs {}
switch -glob $block {
  bz_latency_buffer {
    # capture ORs two late error flags into the metadata after its register
    set shared_inputs {lb_meta_wr_i*}
    # The read data leaves the macros through the quarter select only, and the
    # derandomizer writes it straight into its row registers. The macro's access time
    # of 5.3 ns at the slow corner does not fit in half the period.
    set registered_outputs {rd_rsp_o*}
  }
  bz_scorer {
    # the encoder selects the held energy sum and ORs the suspect flags before the scorer
    set shared_inputs {esum_i* latents_suspect_i}
    # the alignment delay registers the result fields unchanged
    set registered_outputs {latents_o* anomaly_o* esum_o*}
  }
  bz_dec_error {
    # the transposed convolution and the activation delay check parity at their outputs
    set shared_inputs {grid_suspect_i act_error_i*}
  }
  bz_trig_framer {
    # the encoder selects the aligned result by its pointer and ORs parity errors into suspect
    set shared_inputs {trig_req_i*}
  }
  bz_best_choice - bz_super_cells {
    # capture selects the word's dead-mask bits by quarter, and the encoder decodes its phase
    set shared_inputs {dead_i* take_i}
  }
  bz_capture_lane {
    # Samples come from the front-end pins and the quarter through the lock select. The
    # parameter words are the bank registers themselves. Their error bits pass only the
    # bank's parity tree, so they keep the default arrival, which leaves the parity report
    # behind the lane's select its half of the period.
    set shared_inputs {sample_i* quarter_i*}
  }
}

set data_inputs [delete_from_list [all_inputs] [get_ports clk_i]]
set_input_delay -clock clk -max $registered_arrival $data_inputs
set_input_delay -clock clk -min $earliest_arrival $data_inputs
foreach pattern $shared_inputs {
  set_input_delay -clock clk -max $shared_budget [get_ports $pattern]
}

set_output_delay -clock clk -max $shared_budget [all_outputs]
set_output_delay -clock clk -min [expr {-$neighbour_hold}] [all_outputs]
foreach pattern $registered_outputs {
  set_output_delay -clock clk -max $registered_capture [get_ports $pattern]
}

set_driving_cell -lib_cell sg13g2_buf_2 -pin X $data_inputs
set_load 0.01 [all_outputs]
