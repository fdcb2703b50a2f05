# Copy flops of the triple-redundant registers, grouped by protected bit
set ::tmr_copy_pattern {^(.*\.(?:copies|first_stage|second_stage)\\?\[)([0-2])(\\?\].*)$}

proc tmr_copy_groups {} {
  set groups [dict create]
  foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isSequential]} { continue }
    if {![regexp $::tmr_copy_pattern [$inst getName] -> head copy tail]} {
      continue
    }
    dict lappend groups "$head*$tail" $inst
  }
  return $groups
}

# Copy index 0, 1 or 2 of a copy flop
proc tmr_copy_index {inst} {
  regexp $::tmr_copy_pattern [$inst getName] -> head copy tail
  return $copy
}
