# Empty sites beside every copy flop, so that no two copy flops abut. The
# padding lives in the placer and not in the database, so every step that
# places sources this file again.
source [file join [file dirname [info script]] tmr_copies.tcl]

set tmr_pad_sites $::env(TMR_PAD_SITES)
if {$tmr_pad_sites > 0} {
  set tmr_padded {}
  dict for {bit insts} [tmr_copy_groups] {
    foreach inst $insts {
      lappend tmr_padded [$inst getName]
    }
  }
  if {[llength $tmr_padded] > 0} {
    set_placement_padding -left $tmr_pad_sites -right $tmr_pad_sites \
      -instances [get_cells $tmr_padded]
  }
  puts "tmr padding of $tmr_pad_sites sites on [llength $tmr_padded] copy flops"
}
