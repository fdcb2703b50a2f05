# Band rows of the copy flops, one set of bands per copy index

source [file join [file dirname [info script]] tmr_copies.tcl]

set gap_rows $::env(TMR_BAND_GAP_ROWS)
set block [ord::get_db_block]
set micron [[ord::get_db_tech] getDbUnitsPerMicron]

# Padding keeps copies apart within a row only, so copies 0, 1 and 2 get rows
# of their own. The band rows repeat up the core in the order copy 0, gap,
# copy 1, gap, copy 2, gap, which puts two copies of one bit at least
# TMR_BAND_GAP_ROWS + 1 rows apart.
if {$gap_rows > 0} {
  # Core rows by height, as pieces between macros
  set row_pieces [dict create]
  set site_width 0
  set core_left ""
  foreach row [$block getRows] {
    set box [$row getBBox]
    set site_width [[$row getSite] getWidth]
    dict lappend row_pieces [$box yMin] [list [$box xMin] [$box xMax] [$box yMax]]
    if {$core_left eq "" || [$box xMin] < $core_left} {
      set core_left [$box xMin]
    }
  }
  set row_ys [lsort -integer [dict keys $row_pieces]]
  set period [expr {3 * (1 + $gap_rows)}]

  # Copy flops by index, with the width that each takes in its row. A segment
  # must hold the widest cell that sizing may swap in for a copy, or the
  # legalizer carries that copy off to the end of its row.
  set pad [expr {2 * $::env(TMR_PAD_SITES) * $site_width}]
  set members {{} {} {}}
  set needed {0 0 0}
  set widest 0
  set sized_widths [dict create]
  dict for {bit insts} [tmr_copy_groups] {
    foreach inst $insts {
      set copy [tmr_copy_index $inst]
      set master [$inst getMaster]
      set width [expr {[$master getWidth] + $pad}]
      set master_name [$master getName]
      if {![dict exists $sized_widths $master_name]} {
        set sized [$master getWidth]
        set lib_cell [lindex [get_lib_cells -quiet */$master_name] 0]
        if {$lib_cell ne ""} {
          foreach equivalent [sta::find_equiv_cells $lib_cell] {
            set other [[ord::get_db] findMaster [get_name $equivalent]]
            if {$other ne "NULL"} {
              set sized [expr {max($sized, [$other getWidth])}]
            }
          }
        }
        dict set sized_widths $master_name [expr {$sized + $pad}]
      }
      set widest [expr {max($widest, [dict get $sized_widths $master_name])}]
      lset members $copy [concat [lindex $members $copy] [list $inst]]
      lset needed $copy [expr {[lindex $needed $copy] + $width}]
    }
  }

  # Band rows of each copy index and the length that they offer in full
  set band_pieces {{} {} {}}
  set offered {0 0 0}
  for {set copy 0} {$copy < 3} {incr copy} {
    for {set index [expr {$copy * (1 + $gap_rows)}]} {$index < [llength $row_ys]} \
        {incr index $period} {
      set y [lindex $row_ys $index]
      foreach piece [dict get $row_pieces $y] {
        lassign $piece x_min x_max y_max
        lset band_pieces $copy [concat [lindex $band_pieces $copy] [list [list $x_min $y $x_max $y_max]]]
        lset offered $copy [expr {[lindex $offered $copy] + $x_max - $x_min}]
      }
    }
  }

  # Macros are placed after the bands and take band rows in proportion to
  # their area with halo, so the segments are widened by that share. Without
  # this, the seven macros of the fragment buffer left a band region fuller
  # than its rows.
  set core [$block getCoreArea]
  set core_area [expr {double([$core dx]) * [$core dy]}]
  set halo {0 0}
  if {[info exists ::env(MACRO_PLACE_HALO)]} {
    set halo [lmap value $::env(MACRO_PLACE_HALO) {expr {round($value * $micron)}}]
  }
  set macro_area 0.0
  foreach inst [$block getInsts] {
    set master [$inst getMaster]
    if {[$master isBlock]} {
      set macro_area [expr {$macro_area + double([$master getWidth] + 2 * [lindex $halo 0]) \
        * ([$master getHeight] + 2 * [lindex $halo 1])}]
    }
  }
  set open_share [expr {1.0 - $macro_area / $core_area}]
  if {$open_share <= 0.0} {
    error "TMR bands: the macros with their halos cover the core"
  }

  # Segment width from the most crowded copy index
  set density [expr {$::env(TMR_BAND_DENSITY) * $open_share}]
  set pitch [expr {round($::env(TMR_BAND_PITCH_UM) * $micron / $site_width) * $site_width}]
  set share 0.0
  for {set copy 0} {$copy < 3} {incr copy} {
    if {[lindex $offered $copy] == 0} {
      error "TMR bands: the core has no band row for copy $copy"
    }
    set share [expr {max($share, double([lindex $needed $copy]) / [lindex $offered $copy] / $density)}]
  }
  if {$share > 1.0} {
    error [format "TMR bands: the copies need %.2f of their band rows at density %s beside macros" \
      [expr {$share * $density}] $density]
  }
  set segment [expr {int(ceil($share * $pitch / $site_width)) * $site_width}]
  set segment [expr {max($segment, int(ceil(double($widest) / $site_width)) * $site_width)}]
  set full_rows [expr {$segment >= $pitch}]

  # One region and group per copy index. The placer fences every region
  # whatever its type and keeps other cells out, so a band row is not taken
  # whole. It is cut into segments at TMR_BAND_PITCH_UM, just wide enough for
  # the copies at TMR_BAND_DENSITY, and each copy index is shifted by a third
  # of the pitch.
  set boxes {0 0 0}
  for {set copy 0} {$copy < 3} {incr copy} {
    set name tmr_copy_$copy
    if {[$block findRegion $name] ne "NULL"} {
      error "TMR bands: region $name exists already"
    }
    set region [odb::dbRegion_create $block $name]
    set shift [expr {($copy * $pitch / 3) / $site_width * $site_width}]
    foreach piece [lindex $band_pieces $copy] {
      lassign $piece x_min y_min x_max y_max
      if {$full_rows} {
        odb::dbBox_create $region $x_min $y_min $x_max $y_max
        lset boxes $copy [expr {[lindex $boxes $copy] + 1}]
        continue
      }
      set left [expr {$core_left + $shift}]
      if {$left < $x_min} {
        set left [expr {$left + ($x_min - $left + $pitch - 1) / $pitch * $pitch}]
      }
      for {} {$left + $segment <= $x_max} {incr left $pitch} {
        odb::dbBox_create $region $left $y_min [expr {$left + $segment}] $y_max
        lset boxes $copy [expr {[lindex $boxes $copy] + 1}]
      }
    }
    set group [odb::dbGroup_create $region $name]
    foreach inst [lindex $members $copy] {
      $group addInst $inst
    }
  }

  puts [format "tmr bands every %d rows, %s um of %s um pitch, boxes %s, copy flops %s, rows open beside macros %.2f" \
    $period [expr {double($segment) / $micron}] [expr {double($pitch) / $micron}] \
    [join $boxes /] [join [lmap m $members {llength $m}] /] $open_share]
}
