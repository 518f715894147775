# Sign-off reports of one routed unit at both corners

set results $::env(FDL_RESULTS)
set out $::env(FDL_REPORT_DIR)
file mkdir $out

define_corners WC BC
foreach lib [concat $::env(FDL_CELL_LIBS_WC) $::env(FDL_MACRO_LIBS)] {
  read_liberty -corner WC $lib
}
foreach lib [concat $::env(FDL_CELL_LIBS_BC) $::env(FDL_MACRO_LIBS)] {
  read_liberty -corner BC $lib
}
file delete $out/summary.txt
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

# Worst slack of each path group, setup and hold at both corners
foreach corner {WC BC} {
  report_checks -path_delay max -scenes $corner -format end -group_path_count 1 \
    > $out/setup_$corner.txt
  report_checks -path_delay min -scenes $corner -format end -group_path_count 1 \
    > $out/hold_$corner.txt
  report_checks -path_delay max -scenes $corner -group_path_count 5 -digits 1 \
    > $out/setup_paths_$corner.txt
  report_checks -path_delay min -scenes $corner -group_path_count 5 -digits 1 \
    > $out/hold_paths_$corner.txt
}

# Ports without delays, unclocked registers and untimed ends
check_setup -verbose -no_input_delay -no_output_delay -no_clock \
  -unconstrained_endpoints -loops > $out/constraints.txt

report_check_types -max_slew -max_capacitance -violators > $out/design_rules.txt

# Nets that connect two or more pins and have no wire
set block [ord::get_db_block]
set signal_nets 0
set unrouted {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr signal_nets
  if {[$net getWire] eq "NULL"} {
    lappend unrouted [$net getName]
  }
}

set macros 0
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    incr macros
  }
}

set channel [open $out/unrouted.txt w]
foreach name $unrouted {
  puts $channel $name
}
close $channel

report_design_area > $out/area.txt

# The summary comes last, so a run that stops early leaves none
set channel [open $out/summary.txt w]
puts $channel "signal_nets $signal_nets"
puts $channel "unrouted_nets [llength $unrouted]"
puts $channel "async_pins [llength [all_registers -async_pins]]"
puts $channel "instances [llength [$block getInsts]]"
puts $channel "macros $macros"
close $channel
