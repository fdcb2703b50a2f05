# Copy flops of the triple-redundant registers, grouped by protected bit
proc tmr_copy_groups {} {
  set groups [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isSequential]} { continue }
    set name [$inst getName]
    if {![regexp {^(.*\.(?:copies|first_stage|second_stage)\\?\[)([0-2])(\\?\].*)$} $name -> head copy tail]} {
      continue
    }
    dict lappend groups "$head*$tail" $inst
  }
  return $groups
}
