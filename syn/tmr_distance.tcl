# Smallest centre-to-centre distance between two copies of one protected bit
source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
source [file join [file dirname [info script]] tmr_copies.tcl]

set micron [[ord::get_db_tech] getDbUnitsPerMicron]
set bits 0
set short 0
set best ""
set best_pair {}
set abutting 0
dict for {bit insts} [tmr_copy_groups] {
  incr bits
  if {[llength $insts] != 3} {
    incr short
    continue
  }
  set centres {}
  set boxes {}
  foreach inst $insts {
    set box [$inst getBBox]
    lappend boxes [list [$box xMin] [$box yMin] [$box xMax]]
    lappend centres [list [expr {([$box xMin] + [$box xMax]) / 2.0}] \
      [expr {([$box yMin] + [$box yMax]) / 2.0}]]
  }
  foreach {i j} {0 1 0 2 1 2} {
    lassign [lindex $centres $i] xi yi
    lassign [lindex $centres $j] xj yj
    set distance [expr {hypot($xi - $xj, $yi - $yj) / $micron}]
    lassign [lindex $boxes $i] left_i row_i right_i
    lassign [lindex $boxes $j] left_j row_j right_j
    if {$row_i == $row_j && ($right_i == $left_j || $right_j == $left_i)} {
      incr abutting
    }
    if {$best eq "" || $distance < $best} {
      set best $distance
      set best_pair [list [[lindex $insts $i] getName] [[lindex $insts $j] getName]]
    }
  }
}

puts "tmr tmr_placed_bits $bits"
puts "tmr tmr_placed_groups_short $short"
puts "tmr tmr_copy_pairs_abutting $abutting"
if {$best eq ""} {
  puts "tmr tmr_copy_distance_min_um none"
} else {
  puts [format "tmr tmr_copy_distance_min_um %.2f" $best]
  puts "tmr tmr_copy_distance_pair [join $best_pair { }]"
}
puts "tmr tmr_pad_sites $::env(TMR_PAD_SITES)"

# Copy flops that left the band rows of their index
set gap_rows $::env(TMR_BAND_GAP_ROWS)
puts "tmr tmr_band_gap_rows $gap_rows"
if {$gap_rows > 0} {
  set outside 0
  dict for {bit insts} [tmr_copy_groups] {
    foreach inst $insts {
      set region [[ord::get_db_block] findRegion tmr_copy_[tmr_copy_index $inst]]
      set inside 0
      if {$region ne "NULL"} {
        set box [$inst getBBox]
        foreach band [$region getBoundaries] {
          if {[$box xMin] >= [$band xMin] && [$box xMax] <= [$band xMax]
              && [$box yMin] >= [$band yMin] && [$box yMax] <= [$band yMax]} {
            set inside 1
            break
          }
        }
      }
      if {!$inside} {
        incr outside
      }
    }
  }
  puts "tmr tmr_copies_outside_band $outside"
} else {
  puts "tmr tmr_copies_outside_band off"
}
