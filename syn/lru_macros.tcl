# The eight macros of each fk_ram_1r1w stand in two stacks of four whose pin edges face one
# channel, which takes the group's read multiplexers and write fan-out. The groups fill three rows
# of eleven places around an empty middle one, the two RAMs of a bank side by side, and
# neighbouring groups stand back to back across a gap too narrow for rows.

set fk_group_rows 3
set fk_group_cols 11
set fk_stack_macros 4
set fk_back_gap 0.6

proc fk_lru_groups { block } {
  set groups [dict create]
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] } {
      continue
    }
    set name [$inst getName]
    if { ![regexp {g_link_bank\\?\[(\d+)\\?\]\.u_(prev|next)_ram\..*g_row\\?\[(\d+)\\?\]} $name \
        -> bank ram row] } {
      error "lru_macros: $name is not a link macro"
    }
    set key [expr { 2 * $bank + ($ram eq "next" ? 1 : 0) }]
    dict set groups $key $row $inst
  }
  return $groups
}

# places of the groups in snake order down and up the columns, without the middle one
proc fk_group_places { rows cols } {
  set places {}
  set middle_row [expr { $rows / 2 }]
  set middle_col [expr { $cols / 2 }]
  for { set col 0 } { $col < $cols } { incr col } {
    for { set step 0 } { $step < $rows } { incr step } {
      set row [expr { $col % 2 == 0 ? $step : $rows - 1 - $step }]
      if { $row == $middle_row && $col == $middle_col } {
        continue
      }
      lappend places [list $row $col]
    }
  }
  return $places
}

proc fk_place_lru_macros { } {
  global fk_group_rows fk_group_cols fk_stack_macros fk_back_gap
  set block [ord::get_db_block]
  set dbu [$block getDefUnits]
  set core [$block getCoreArea]
  set groups [fk_lru_groups $block]
  set places [fk_group_places $fk_group_rows $fk_group_cols]
  if { [dict size $groups] > [llength $places] } {
    error "lru_macros: [dict size $groups] groups for [llength $places] places"
  }

  set first [lindex [dict values [dict get $groups 0]] 0]
  set macro_width [expr { double([[$first getMaster] getWidth]) / $dbu }]
  set macro_height [expr { double([[$first getMaster] getHeight]) / $dbu }]
  set core_x [expr { double([$core xMin]) / $dbu }]
  set core_y [expr { double([$core yMin]) / $dbu }]
  set core_width [expr { double([$core dx]) / $dbu }]
  set core_height [expr { double([$core dy]) / $dbu }]

  # channel width from what the columns leave
  set channel [expr { ($core_width - $fk_group_cols * 2 * $macro_width
    - ($fk_group_cols + 1) * $fk_back_gap) / $fk_group_cols }]
  set group_width [expr { 2 * $macro_width + $channel }]
  set group_height [expr { $fk_stack_macros * $macro_height }]

  # leftover height in six parts, two to each channel between rows of groups
  set spare [expr { $core_height - $fk_group_rows * $group_height }]
  if { $channel < 8 || $spare < 0 } {
    error "lru_macros: the core of [format %.1f $core_width] by [format %.1f $core_height] um\
      is too small"
  }
  set edge [expr { $spare / (2 * $fk_group_rows) }]
  puts [format "lru_macros: channels %.2f um wide, rows of groups %.2f um apart" $channel \
    [expr { 2 * $edge }]]

  dict for {key rows} $groups {
    lassign [lindex $places $key] group_row group_col
    set left [expr { $core_x + $fk_back_gap + $group_col * ($group_width + $fk_back_gap) }]
    set bottom [expr { $core_y + $edge + $group_row * ($group_height + 2 * $edge) }]
    dict for {row inst} $rows {
      set stack [expr { $row / $fk_stack_macros }]
      set level [expr { $row % $fk_stack_macros }]
      set y [expr { $bottom + $level * $macro_height }]
      if { $stack == 0 } {
        # pins on the right edge
        set x $left
        set orientation MY
      } else {
        set x [expr { $left + $macro_width + $channel }]
        set orientation R0
      }
      $inst setOrient $orientation
      $inst setLocation [expr { round($x * $dbu) }] [expr { round($y * $dbu) }]
      $inst setPlacementStatus FIRM
    }
  }
  puts "lru_macros: [dict size $groups] groups placed"
}

fk_place_lru_macros
