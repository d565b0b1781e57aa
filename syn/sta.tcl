foreach lib $::env(TIC_LIB_FILES) {
  read_liberty $lib
}
read_verilog $::env(TIC_NETLIST)
link_design $::env(TIC_TOP)
read_sdc $::env(TIC_SDC)

proc endpoints_of {prefix} {
  set pins {}
  foreach pin [all_registers -data_pins] {
    if {$prefix eq "" || [string match "$prefix/*" [get_full_name $pin]]} {
      lappend pins $pin
    }
  }
  return $pins
}

proc worst_slack {args} {
  set ends [find_timing_paths {*}$args -path_delay max -group_path_count 1]
  if {[llength $ends] == 0} {
    return "-"
  }
  return [sta::format_time [[lindex $ends 0] slack] 1]
}

puts "worst setup slack per unit (ps), all paths and register to register"
set launch [all_registers -clock_pins]
foreach unit $::env(TIC_UNITS) {
  set name [lindex [split $unit :] 0]
  set pins [endpoints_of [lindex [split $unit :] 1]]
  if {[llength $pins] == 0} {
    puts [format "%-12s no registers" $name]
    continue
  }
  puts [format "%-12s %10s %10s" $name [worst_slack -to $pins] [worst_slack -from $launch -to $pins]]
}
puts [format "%-12s %10s" outputs [worst_slack -to [all_outputs]]]

# The reset is timed as synthesized, through abc's fanout buffers and without
# wires, so these are estimates and make pnr gives the sign-off figures.
# OpenSTA accepts set_ideal_network but ignores it.
set reset [get_ports i_rst_n]
puts "\nworst setup slack from i_rst_n (ps)"
puts [format "%-12s %10s" registers [worst_slack -from $reset -to [all_registers -data_pins]]]
puts [format "%-12s %10s" outputs [worst_slack -from $reset -to [all_outputs]]]

foreach unit $::env(TIC_UNITS) {
  set pins [endpoints_of [lindex [split $unit :] 1]]
  if {[llength $pins] == 0} {
    continue
  }
  puts "\ncritical path of [lindex [split $unit :] 0]"
  report_checks -to $pins -path_delay max -group_path_count 1 -fields {fanout} -digits 1
}
puts "\ncritical path to an output"
report_checks -to [all_outputs] -path_delay max -group_path_count 1 -fields {fanout} -digits 1
puts "\ncritical path from i_rst_n"
report_checks -from $reset -path_delay max -group_path_count 1 -fields {fanout} -digits 1
