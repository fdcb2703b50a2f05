# Sign-off figures of a routed unit: slack at each corner and unrouted nets
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

foreach corner $::env(CORNERS) {
  puts [format "signoff setup_wns_%s_ns %.3f" $corner [worst_slack -max -corner $corner]]
  puts [format "signoff hold_wns_%s_ns %.3f" $corner [worst_slack -min -corner $corner]]
  puts [format "signoff setup_tns_%s_ns %.3f" $corner [total_negative_slack -max -corner $corner]]
  puts [format "signoff hold_tns_%s_ns %.3f" $corner [total_negative_slack -min -corner $corner]]
  report_checks -corner $corner -path_delay max -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -corner $corner -path_delay min -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt

  # Worst hold at the ports, which only the port budgets cover. One path comes
  # back per path group (removal from rst_n has a group of its own), so we take
  # the smallest.
  foreach {side option pins} [list outputs -to [all_outputs] inputs -from [all_inputs]] {
    set worst ""
    foreach path [find_timing_paths -corner $corner -path_delay min $option $pins \
        -group_path_count 1] {
      if {$worst eq "" || [get_property $path slack] < [get_property $worst slack]} {
        set worst $path
      }
    }
    puts [format "signoff hold_wns_%s_%s_ns %.3f %s %s" $side $corner [get_property $worst slack] \
      [get_full_name [get_property $worst startpoint]] [get_full_name [get_property $worst endpoint]]]
  }
  report_checks -corner $corner -path_delay min -to [all_outputs] -group_path_count 5 \
    > $::env(REPORTS_DIR)/signoff_hold_outputs_$corner.rpt
}

# Signal and clock nets with two or more pins and no routed wire
set unrouted 0
set signal_nets 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] ni {SIGNAL CLOCK}} { continue }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} { continue }
  incr signal_nets
  if {[$net getWire] eq "NULL"} { incr unrouted }
}
puts "signoff signal_nets $signal_nets"
puts "signoff unrouted_nets $unrouted"
puts "signoff instances [llength [[ord::get_db_block] getInsts]]"
set die [[ord::get_db_block] getDieArea]
set micron [[ord::get_db_tech] getDbUnitsPerMicron]
puts [format "signoff die_um %.0fx%.0f" [expr {[$die dx] / double($micron)}] [expr {[$die dy] / double($micron)}]]
