# Layout constraints of every unit: the synthesis clocks and port budgets, with
# resets timed from clock tree synthesis on

set env(FDL_TIME_RESETS) 1
source $::env(FDL_SYN_DIR)/fdl.sdc

# Until the clock tree is built the reset nets are unbuffered, so their
# recovery and removal checks are cut here and restored by time_resets.tcl.
# Paths from a reset into register data pins stay timed.
foreach reset_port {rst_ni preset_ni} {
  if {[llength [get_ports -quiet $reset_port]] > 0 &&
      [llength [all_registers -async_pins]] > 0} {
    set_false_path -from [get_ports $reset_port] -to [all_registers -async_pins]
  }
}
