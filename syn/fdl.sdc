# Timing constraints of fdl_top and of each unit synthesized alone. Times are in ps.

set core_period 2083
set apb_period 10000

# Port budgets. Every block boundary is taken to be registered on the far side,
# so a port gets about a fifth of its clock.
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
if {[llength [get_ports -quiet clk_i]] > 0} {
  create_clock -name clk_i -period $core_period [get_ports clk_i]
} else {
  create_clock -name clk_i -period $core_period
}

set has_apb_clock [expr {[llength [get_ports -quiet pclk_i]] > 0}]
if {$has_apb_clock} {
  create_clock -name pclk_i -period $apb_period [get_ports pclk_i]
}

set_clock_uncertainty -setup $setup_uncertainty [all_clocks]
set_clock_uncertainty -hold $hold_uncertainty [all_clocks]

# The cells' own slew limit, set on the design so that synthesis buffers wide
# nets itself instead of leaving them to layout
set max_slew 320
set_max_transition $max_slew [current_design]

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

# Sort the ports by clock domain
set apb_port_pattern {^(psel_i|penable_i|pwrite_i|paddr_i|pwdata_i|pstrb_i|pprot_i|prdata_o|pready_o|pslverr_o)(\[|$)}
set core_inputs {}
set apb_inputs {}
set core_outputs {}
set apb_outputs {}

foreach port [all_inputs -no_clocks] {
  set name [get_full_name $port]
  if {[regexp {^(clk_i|pclk_i|rst_ni|preset_ni)$} $name]} {
    continue
  }
  if {$has_apb_clock && [regexp $apb_port_pattern $name]} {
    lappend apb_inputs $port
  } else {
    lappend core_inputs $port
  }
}

foreach port [all_outputs] {
  set name [get_full_name $port]
  if {$has_apb_clock && [regexp $apb_port_pattern $name]} {
    lappend apb_outputs $port
  } else {
    lappend core_outputs $port
  }
}

# Core domain ports
if {[llength $core_inputs] > 0} {
  set_input_delay -clock clk_i -max $core_in_max $core_inputs
  set_input_delay -clock clk_i -min $core_in_min $core_inputs
  set_driving_cell -lib_cell $driving_cell $core_inputs
}
if {[llength $core_outputs] > 0} {
  set_output_delay -clock clk_i -max $core_out_max $core_outputs
  set_output_delay -clock clk_i -min $core_out_min $core_outputs
  set_load $port_load $core_outputs
}

# APB domain ports
if {[llength $apb_inputs] > 0} {
  set_input_delay -clock pclk_i -max $apb_in_max $apb_inputs
  set_input_delay -clock pclk_i -min $apb_in_min $apb_inputs
  set_driving_cell -lib_cell $driving_cell $apb_inputs
}
if {[llength $apb_outputs] > 0} {
  set_output_delay -clock pclk_i -max $apb_out_max $apb_outputs
  set_output_delay -clock pclk_i -min $apb_out_min $apb_outputs
  set_load $port_load $apb_outputs
}

# Resets
#
# Both resets are released synchronously to their own clock outside the block,
# so their recovery and removal are real checks. Until placement the reset nets
# are unbuffered and reach thousands of flops, so we cut them by default and
# time them only when FDL_TIME_RESETS is set to 1, which is meant for timing
# after clock tree synthesis.
if {[llength [get_ports -quiet rst_ni]] > 0} {
  set_input_delay -clock clk_i -max $core_in_max [get_ports rst_ni]
  set_input_delay -clock clk_i -min $core_in_min [get_ports rst_ni]
  set_driving_cell -lib_cell $driving_cell [get_ports rst_ni]
  if {![info exists env(FDL_TIME_RESETS)] || $env(FDL_TIME_RESETS) == 0} {
    set_false_path -from [get_ports rst_ni]
  }
}
if {$has_apb_clock && [llength [get_ports -quiet preset_ni]] > 0} {
  set_input_delay -clock pclk_i -max $apb_in_max [get_ports preset_ni]
  set_input_delay -clock pclk_i -min $apb_in_min [get_ports preset_ni]
  set_driving_cell -lib_cell $driving_cell [get_ports preset_ni]
  if {![info exists env(FDL_TIME_RESETS)] || $env(FDL_TIME_RESETS) == 0} {
    set_false_path -from [get_ports preset_ni]
  }
}
