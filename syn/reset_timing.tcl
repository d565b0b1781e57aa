source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

# worst slack from the reset, read by pnr_check.py
set reset [get_ports i_rst_n]
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set paths [find_timing_paths -from $reset -path_delay $delay -scenes $corner -group_path_count 1]
    set slack none
    if {[llength $paths] > 0} {
      set slack [sta::format_time [[lindex $paths 0] slack] 1]
    }
    puts "reset $corner $check $slack"
  }
}

foreach {corner delay} {WC max BC min} {
  puts "\ncritical reset path, $corner $delay"
  report_checks -from $reset -path_delay $delay -scenes $corner -fields {fanout slew} -digits 1
}
