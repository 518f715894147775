# Layout constraints of every unit and of fdl_top. Times are in ps.

set core_period 2083
set apb_period 10000

# Port budgets, as in synthesis: the far side of every port is registered
set core_in_max 420
set core_in_min 40
set core_out_max 420
set core_out_min 20
set apb_in_max 2000
set apb_in_min 100
set apb_out_max 2000
set apb_out_min 50

set setup_uncertainty 50
set hold_uncertainty 15

set driving_cell BUFx2_ASAP7_75t_R
set port_load 3.0

# Clocks
create_clock -name clk_i -period $core_period [get_ports -quiet clk_i]
set has_apb_clock [expr {[llength [get_ports -quiet pclk_i]] > 0}]
if {$has_apb_clock} {
  create_clock -name pclk_i -period $apb_period [get_ports pclk_i]
}

set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# Clock crossings
#
# The two clocks are unrelated, and every path between them is in the APB bridge. Its held
# command (cmd_*_q) and held response (rsp_rdata_q, rsp_error_q) cross without a synchronizer
# and are sampled at least two cycles of the capturing clock after the request or acknowledge
# level that goes with them reaches its synchronizer. We bound every crossing, those levels
# into the first synchronizer stage included, by one period of the capturing clock, so a held
# bit settles at least a cycle before it is sampled. Clock latency is left out because the
# two trees are unrelated, and hold is not checked across.
if {$has_apb_clock} {
  set_max_delay -ignore_clock_latency -from [get_clocks pclk_i] -to [get_clocks clk_i] \
    $core_period
  set_max_delay -ignore_clock_latency -from [get_clocks clk_i] -to [get_clocks pclk_i] \
    $apb_period
  set_false_path -hold -from [get_clocks pclk_i] -to [get_clocks clk_i]
  set_false_path -hold -from [get_clocks clk_i] -to [get_clocks pclk_i]
}

# Port delays count from the clock at one register of the domain, because the
# registers on the far side of a port hang on the same tree in the assembled
# block. Without a reference the whole insertion delay of the unit's tree,
# about 300 ps at the slow corner, would fall on the hold side of every input.
# Before the tree exists the reference is the ideal clock.
proc port_reference {clock} {
  set names {}
  foreach pin [all_registers -edge_triggered -clock_pins -clock [get_clocks $clock]] {
    if {![string match fake* [get_property [get_cells -of_objects $pin] ref_name]]} {
      lappend names [get_full_name $pin]
    }
  }
  if {[llength $names] == 0} {
    return {}
  }
  return [list -reference_pin [get_pins [lindex [lsort $names] 0]]]
}
set core_reference [port_reference clk_i]
set apb_reference {}
if {$has_apb_clock} {
  set apb_reference [port_reference pclk_i]
}

# Ports by domain
set apb_names {^(psel_i|penable_i|pwrite_i|paddr_i|pwdata_i|pstrb_i|pprot_i|prdata_o|pready_o|pslverr_o|preset_ni)(\[|$)}
set core_inputs {}
set apb_inputs {}
set core_outputs {}
set apb_outputs {}

foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {$has_apb_clock && [regexp $apb_names $name]} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}
foreach port [all_outputs] {
  if {$has_apb_clock && [regexp $apb_names [get_full_name $port]]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Delays
if {[llength $core_inputs] > 0} {
  set_input_delay -clock clk_i {*}$core_reference -max $core_in_max $core_inputs
  set_input_delay -clock clk_i {*}$core_reference -min $core_in_min $core_inputs
  set_driving_cell -lib_cell $driving_cell $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk_i {*}$core_reference -max $core_out_max $core_outputs
  set_output_delay -clock clk_i {*}$core_reference -min $core_out_min $core_outputs
  set_load $port_load $core_outputs
}
if {[llength $apb_inputs] > 0} {
  set_input_delay -clock pclk_i {*}$apb_reference -max $apb_in_max $apb_inputs
  set_input_delay -clock pclk_i {*}$apb_reference -min $apb_in_min $apb_inputs
  set_driving_cell -lib_cell $driving_cell $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -clock pclk_i {*}$apb_reference -max $apb_out_max $apb_outputs
  set_output_delay -clock pclk_i {*}$apb_reference -min $apb_out_min $apb_outputs
  set_load $port_load $apb_outputs
}

# Resets
#
# Both resets are released on their own clock outside the block. Until the
# clock tree is built their nets are unbuffered, so the recovery and removal
# checks are cut here and restored by time_resets.tcl. Paths from a reset into
# register data pins stay timed.
foreach reset_port {rst_ni preset_ni} {
  if {[llength [get_ports -quiet $reset_port]] > 0 &&
      [llength [all_registers -async_pins]] > 0} {
    set_false_path -from [get_ports $reset_port] -to [all_registers -async_pins]
  }
}
