# gatesyn script: synthesis and timing of one top at the slow corner
#
# Words: top NAME out DIR sources FILE.f sdc FILE libs {..} macro_libs {..}
#        dont_use {..} defines {..} resets {..} threads N paths N effort E
#        [aim_period PS]

array set opt {
  defines {}
  dont_use {}
  macro_libs {}
  threads 4
  paths 20
  effort medium
  resets {rst_ni}
  aim_period {}
}
array set opt $argv

foreach key {top out sources sdc libs} {
  if {![info exists opt($key)]} {
    puts stderr "synth.tcl: missing word $key"
    exit 2
  }
}

# Read a file list: +incdir+, +define+, nested -f and source files
proc read_file_list {path includes_var defines_var files_var} {
  upvar $includes_var includes
  upvar $defines_var defines
  upvar $files_var files
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set nested 0
  foreach line [split $text "\n"] {
    regsub {//.*$} $line {} line
    regsub {#.*$} $line {} line
    foreach word $line {
      if {$nested} {
        read_file_list $word includes defines files
        set nested 0
      } elseif {$word eq "-f" || $word eq "-F"} {
        set nested 1
      } elseif {[regexp {^\+incdir\+(.*)$} $word -> dirs]} {
        foreach dir [split [string trimright $dirs +] +] {
          lappend includes $dir
        }
      } elseif {[regexp {^\+define\+(.*)$} $word -> names]} {
        foreach name [split [string trimright $names +] +] {
          lappend defines $name
        }
      } else {
        lappend files $word
      }
    }
  }
}

set includes {}
set defines $opt(defines)
set files {}
read_file_list $opt(sources) includes defines files

file mkdir $opt(out)
set_thread_count $opt(threads)

# Libraries, cells before macros
read_liberty -dont_use $opt(dont_use) {*}$opt(libs)
if {[llength $opt(macro_libs)] > 0} {
  read_liberty {*}$opt(macro_libs)
}

# A register must hold its own value, not its complement, so that the netlist
# can be proved against the RTL register by register.
set_design_rules -same_polarity
set_reset_inputs {*}$opt(resets)

set read_words [list -top $opt(top)]
foreach dir $includes {
  lappend read_words -include $dir
}
foreach name $defines {
  lappend read_words -define $name
}
read_rtl {*}$read_words {*}$files

read_sdc $opt(sdc)

# Buffer every signal that reaches eight or more register or macro data pins.
# Left to layout, such nets stay unbuffered in the netlist, and the timing
# reports below would show a single cell driving a whole row of RAM macros.
set_layout_estimate -figures {pin_trees 8}

# gatesyn builds until its own estimate of the layout meets the clock and then
# trades the spare time for area, while the reports below time the netlist
# with ideal clocks and wires by fan-out, which has come out 100 to 340 ps worse
# on the whole block. An aim period shorter than the constraints' clock keeps
# that room. The reports still time against the constraints.
set synth_words [list -effort $opt(effort)]
if {$opt(aim_period) ne ""} {
  lappend synth_words -period $opt(aim_period)
}
synthesize {*}$synth_words

# Reports
set out $opt(out)
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt
report_checks -path_count $opt(paths) -digits 1 > $out/worst_paths.txt
report_checks -path_count 1000000 -format end -digits 1 > $out/endpoints.txt
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
  -path_count $opt(paths) -digits 1 > $out/register_paths.txt
report_estimate -path_count 4 > $out/estimate.txt

# Paths between the two clocks, each under its maximum delay
if {[llength [get_clocks -quiet pclk_i]] > 0} {
  report_checks -from [get_clocks pclk_i] -to [get_clocks clk_i] -path_count 1000000 \
    -format end -digits 1 > $out/crossings_to_core.txt
  report_checks -from [get_clocks clk_i] -to [get_clocks pclk_i] -path_count 1000000 \
    -format end -digits 1 > $out/crossings_to_apb.txt
}

report_check_types -digits 1 > $out/design_rules.txt
write_netlist $out/netlist.v

set worst [worst_slack -max]
set channel [open $out/summary.txt w]
puts $channel "top $opt(top)"
puts $channel "worst_slack [format %.1f $worst]"
puts $channel "total_negative_slack [format %.1f [total_negative_slack -max]]"
close $channel
