# latency buffer macros in facing pairs of rows
# Every macro has its pins on one long edge. In each pair the lower row is mirrored (MX),
# so both rows face one shared channel and the pairs stand back to back with a small gap.
# A pair holds the same column of all four banks, banks 0 and 1 on the left and 2 and 3
# on the right, so bit i of the four banks meets in one channel and the read multiplexer
# and the write fanout of a column never leave it. The pairs from the bottom hold data
# columns 0 and 1, the check columns with the metadata array, and data column 2.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set site_width 0.48
set row_height 3.78
set core [$block getCoreArea]
set core_x [ord::dbu_to_microns [$core xMin]]
set core_y [ord::dbu_to_microns [$core yMin]]
lassign $::env(MACRO_PLACE_HALO) halo_x halo_y

# geometry in microns from the core origin
set left_margin 80
set column_gap 40
set edge_gap 10
set channel 140
set back_gap 20
set check_gap 20
set pair_order {0 1 check 2}

proc snap { value step { origin 0 } } {
  return [expr {$origin + round(($value - $origin) / $step) * $step}]
}

proc width_of { name } {
  set master [[ord::get_db] findMaster $name]
  return [ord::dbu_to_microns [$master getWidth]]
}

set wide [width_of RM_IHPSG13_1P_256x64_c2_bm_bist]
set narrow [width_of RM_IHPSG13_1P_256x16_c2_bm_bist]
set macro_height [ord::dbu_to_microns [[[ord::get_db] findMaster RM_IHPSG13_1P_256x64_c2_bm_bist] getHeight]]
set pair_pitch [expr {2 * $macro_height + $channel + $back_gap}]
set left_x [expr {$core_x + $left_margin}]
set right_x [expr {$left_x + $wide + $column_gap}]

# lower edge of each pair's rows and its channel, for the pin regions below
set pair_y {}
set channel_y {}
for { set pair 0 } { $pair < [llength $pair_order] } { incr pair } {
  set lower [snap [expr {$core_y + $edge_gap + $pair * $pair_pitch}] $row_height $core_y]
  set upper [snap [expr {$lower + $macro_height + $channel}] $row_height $core_y]
  lappend pair_y [list $lower $upper]
  lappend channel_y [list [expr {$lower + $macro_height}] $upper]
}

proc place_macro { inst pair upper x } {
  global block dbu site_width pair_y halo_x halo_y
  set y [lindex $pair_y $pair [expr {$upper ? 1 : 0}]]
  set x [snap $x $site_width]
  $inst setOrient [expr {$upper ? "R0" : "MX"}]
  $inst setLocation [expr {round($x * $dbu)}] [expr {round($y * $dbu)}]
  $inst setPlacementStatus FIRM

  # Place the halo as four strips, not one box over the macro, because the macro placer
  # counts a blockage over a macro twice and finds no room left for the cells.
  set box [$inst getBBox]
  set x0 [$box xMin]
  set y0 [$box yMin]
  set x1 [$box xMax]
  set y1 [$box yMax]
  set dx [expr {round($halo_x * $dbu)}]
  set dy [expr {round($halo_y * $dbu)}]
  odb::dbBlockage_create $block [expr {$x0 - $dx}] [expr {$y0 - $dy}] [expr {$x1 + $dx}] $y0
  odb::dbBlockage_create $block [expr {$x0 - $dx}] $y1 [expr {$x1 + $dx}] [expr {$y1 + $dy}]
  odb::dbBlockage_create $block [expr {$x0 - $dx}] $y0 $x0 $y1
  odb::dbBlockage_create $block $x1 $y0 [expr {$x1 + $dx}] $y1
}

set placed 0
foreach inst [$block getInsts] {
  if { ![[$inst getMaster] isBlock] } {
    continue
  }
  set name [$inst getName]
  if { [regexp {u_bank\\?\[(\d+)\\?\].*g_column\\?\[(\d+)\\?\]} $name -> bank column] } {
    set upper [expr {$bank % 2 == 0}]
    set side [expr {$bank / 2}]
    if { $column < 3 } {
      set pair [lsearch -exact $pair_order $column]
      set x [expr {$side ? $right_x : $left_x}]
    } else {
      set pair [lsearch -exact $pair_order check]
      set x [expr {$left_x + $side * ($narrow + $check_gap)}]
    }
  } elseif { [string match "u_meta*" $name] } {
    set pair [lsearch -exact $pair_order check]
    set upper 1
    set x $right_x
  } else {
    utl::error FLW 1 "no place for macro $name"
  }
  place_macro $inst $pair $upper $x
  incr placed
}
puts "placed $placed macros"

# port regions
# Write data of a column enters on the left edge and its read data leaves on the right
# edge, both within that column's channel. Control, metadata and the check columns' read
# data use the channel of the check pair.
# The bit ranges follow the packed layouts of lb_wr_t and rd_rsp_t in bz_pkg: data column
# c is lb_wr_i[64c +: 64] and rd_rsp_o[26 + 64c +: 64]. They are checked against the
# block's ports below: every bit named here must be a port bit, and every port bit must
# be in exactly one region, so a changed port width stops the flow. The one exception is
# events_o, whose width is read from the block (see port_width).
set region_of [dict create]

proc bits { port low high } {
  set names {}
  for { set bit $low } { $bit <= $high } { incr bit } {
    lappend names "$port\[$bit\]"
  }
  return $names
}

# events_o is the whole bz_events_t of bz_pkg, most of whose bits this block ties to 0,
# so its width is read from the block rather than written here
proc port_width { port } {
  global block
  set width 0
  foreach bterm [$block getBTerms] {
    if { [string match "$port\\\[*" [$bterm getName]] } {
      incr width
    }
  }
  return $width
}

proc channel_region { edge pair } {
  global channel_y
  lassign [lindex $channel_y $pair] low high
  return "$edge:[format %.2f [expr {$low + 4}]]-[format %.2f [expr {$high - 4}]]"
}

proc constrain_pins { names edge pair } {
  global block region_of
  foreach name $names {
    if { [$block findBTerm $name] == "NULL" } {
      utl::error FLW 2 "pin region names $name, which is not a port of [$block getName]"
    }
    if { [dict exists $region_of $name] } {
      utl::error FLW 3 "port $name is in two pin regions"
    }
    dict set region_of $name "$edge $pair"
  }
  set_io_pin_constraint -pin_names $names -region [channel_region $edge $pair]
}

for { set column 0 } { $column < 3 } { incr column } {
  set pair [lsearch -exact $pair_order $column]
  set low [expr {64 * $column}]
  constrain_pins [bits lb_wr_i $low [expr {$low + 63}]] left $pair
  constrain_pins [bits rd_rsp_o [expr {26 + $low}] [expr {26 + $low + 63}]] right $pair
}

set pair [lsearch -exact $pair_order check]
constrain_pins [concat clk_i [bits rst_ni 0 2] [bits grid_rst_ni 0 2] [bits read_rst_ni 0 2] \
  [bits slot_i 0 47] [bits lb_wr_i 192 202] [bits lb_meta_wr_i 0 26] [bits rd_req_i 0 8]] left $pair
set events [bits events_o 0 [expr {[port_width events_o] - 1}]]
constrain_pins [concat [bits rd_rsp_o 0 25] [bits rd_rsp_o 218 236] $events] right $pair

set unplaced {}
foreach bterm [$block getBTerms] {
  if { [$bterm getSigType] in {POWER GROUND} } {
    continue
  }
  if { ![dict exists $region_of [$bterm getName]] } {
    lappend unplaced [$bterm getName]
  }
}
if { [llength $unplaced] > 0 } {
  utl::error FLW 4 "ports without a pin region: [lrange $unplaced 0 9]"
}
puts "pin regions for [dict size $region_of] port bits"
