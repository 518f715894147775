# Reset recovery and removal, once the reset nets are buffered

foreach reset_port {rst_ni preset_ni} {
  if {[llength [get_ports -quiet $reset_port]] > 0 &&
      [llength [all_registers -async_pins]] > 0} {
    unset_path_exceptions -from [get_ports $reset_port] -to [all_registers -async_pins]
  }
}

estimate_parasitics -placement
repair_timing_helper
detailed_placement
check_placement -verbose
