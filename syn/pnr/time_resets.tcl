# Reset recovery and removal, once the reset nets are buffered

foreach reset_port {rst_ni preset_ni} {
  if {[llength [get_ports -quiet $reset_port]] > 0 &&
      [llength [all_registers -async_pins]] > 0} {
    unset_path_exceptions -from [get_ports $reset_port] -to [all_registers -async_pins]
  }
}

# The ports' virtual clock spans both corners after the tree, and the stock
# repair stops at its hold buffer cap well short of that, so we allow more.
estimate_parasitics -placement
repair_timing_helper -max_buffer_percent 50
detailed_placement
check_placement -verbose
