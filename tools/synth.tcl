# Synthesis of one block with gatesyn at one corner.
# Usage: gatesyn tools/synth.tcl KEY VALUE ...
#   top, filelist, sdc, out (required)
#   lib (repeated, standard cells first and macros last), lef (repeated)
#   dont_use (repeated), stages (folder for the equivalence checker)
#   blackbox (repeated), define (repeated), parameter (repeated, NAME=VALUE of
#   the top), boxes_by_parameters (1 names each parameter set of a box apart)

array set opt {top "" filelist "" sdc "" out "" stages ""}
set libs {}
set lefs {}
set dont_use {}
set blackboxes {}
set defines {}
set parameters {}
set boxes_by_parameters 0
foreach {key value} $argv {
  switch -- $key {
    lib      { lappend libs $value }
    lef      { lappend lefs $value }
    dont_use { lappend dont_use $value }
    blackbox { lappend blackboxes $value }
    define   { lappend defines $value }
    parameter { lappend parameters $value }
    boxes_by_parameters { set boxes_by_parameters $value }
    top - filelist - sdc - out - stages { set opt($key) $value }
    default  { error "synth.tcl: unknown key $key" }
  }
}
foreach key {top filelist sdc out} {
  if {$opt($key) eq ""} { error "synth.tcl: $key is required" }
}

# Expand a file list, nested -f lists relative to the current folder
proc read_file_list {path} {
  set files {}
  set channel [open $path r]
  set text [read $channel]
  close $channel
  set lines [split $text "\n"]
  for {set i 0} {$i < [llength $lines]} {incr i} {
    set line [string trim [lindex $lines $i]]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} { continue }
    set words [regexp -all -inline {\S+} $line]
    set first [lindex $words 0]
    if {$first eq "-f" || $first eq "-F"} {
      set files [concat $files [read_file_list [lindex $words 1]]]
    } elseif {[string match "+*" $first] || [string match "-*" $first]} {
      error "synth.tcl: $path: option $first is not handled"
    } else {
      lappend files $first
    }
  }
  return $files
}

file mkdir $opt(out)
# A shared machine may ask for fewer threads (TOOL_THREADS)
if {[info exists ::env(TOOL_THREADS)] && $::env(TOOL_THREADS) ne ""} {
  set_thread_count $::env(TOOL_THREADS)
} else {
  set_thread_count 8
}

# Libraries, the first sets the units
read_liberty $libs
if {[llength $lefs] > 0} {
  read_lef $lefs
}
if {[llength $dont_use] > 0} {
  set_dont_use $dont_use
}

# Design
set rtl_options [list -top $opt(top)]
foreach box $blackboxes { lappend rtl_options -blackbox $box }
foreach define $defines { lappend rtl_options -define $define }
foreach parameter $parameters { lappend rtl_options -parameter $parameter }
if {$boxes_by_parameters} { lappend rtl_options -boxes_by_parameters }
read_rtl {*}$rtl_options [read_file_list $opt(filelist)]

# A register keeps the polarity of the source, so that the equivalence
# checker can pair it
set_design_rules -same_polarity
set_reset_inputs rst_n

# The constraints time data pins only before placement
set before_placement 1
read_sdc $opt(sdc)

if {$opt(stages) ne ""} {
  synthesize -stages $opt(stages)
} else {
  synthesize
}

# Results
write_netlist $opt(out)/$opt(top).v
report_results > $opt(out)/results.rpt
report_cell_usage > $opt(out)/cells.rpt
report_design_area > $opt(out)/area.rpt
report_worst_slack -max > $opt(out)/worst_slack.rpt
report_tns -max > $opt(out)/tns.rpt
report_estimate -path_count 4 > $opt(out)/estimate.rpt
report_checks -path_delay max -group_path_count 20 -fields {fanout cap slew} > $opt(out)/setup.rpt
report_checks -path_delay max -group_path_count 200 -format end > $opt(out)/setup_ends.rpt
report_check_types -max_slew -max_capacitance -max_fanout -violators > $opt(out)/design_rules.rpt
