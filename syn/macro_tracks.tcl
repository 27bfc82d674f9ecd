proc fk_track_pattern { block layer_name direction } {
  set layer [[[ord::get_db] getTech] findLayer $layer_name]
  set grid [$block findTrackGrid $layer]
  if { $direction eq "x" } {
    set positions [$grid getGridX]
  } else {
    set positions [$grid getGridY]
  }
  set origin [lindex $positions 0]
  return [list $origin [expr { [lindex $positions 1] - $origin }]]
}

# distance from position to the nearest track on the side given by sign (+1 or -1)
proc fk_track_distance { position pattern sign } {
  lassign $pattern origin step
  return [expr { ((($origin - $position) * $sign) % $step + $step) % $step }]
}

proc fk_gcd { a b } {
  while { $b != 0 } {
    set next [expr { $a % $b }]
    set a $b
    set b $next
  }
  return $a
}

# A via on a track in the inner half of a macro pin reaches the macro's own M4 rails, which in
# fakeregfile_128x64 begin 24 nm behind the pins. Each macro is moved by less than the common
# pitch of M3 and M5 so that their nearest tracks lie just outside its pins.
proc fk_align_macros { } {
  set block [ord::get_db_block]
  set dbu [$block getDefUnits]
  set m3 [fk_track_pattern $block M3 x]
  set m4 [fk_track_pattern $block M4 y]
  set m5 [fk_track_pattern $block M5 x]
  set m3_step [lindex $m3 1]
  set m5_step [lindex $m5 1]
  set period [expr { $m3_step * $m5_step / [fk_gcd $m3_step $m5_step] }]

  # M4 half widths of the M3 and M5 vias, less half a pin
  set m3_reach [expr { round(0.008 * $dbu) }]
  set m5_reach [expr { round(0.011 * $dbu) }]

  set core [$block getCoreArea]
  set moved 0
  foreach inst [$block getInsts] {
    if { ![[$inst getMaster] isBlock] || ![$inst isPlaced] } {
      continue
    }
    set box [$inst getBBox]
    set pin_box ""
    foreach iterm [$inst getITerms] {
      if { [$iterm getSigType] eq "SIGNAL" && [llength [[$iterm getMTerm] getMPins]] > 0 } {
        set pin_box [$iterm getBBox]
        break
      }
    }
    if { $pin_box eq "" } {
      continue
    }
    if { [$pin_box xMin] == [$box xMin] } {
      set outward -1
    } elseif { [$pin_box xMax] == [$box xMax] } {
      set outward 1
    } else {
      puts "macro_tracks: [$inst getName] has no pins on a left or right edge, left in place"
      continue
    }
    set centre_x [expr { ([$pin_box xMin] + [$pin_box xMax]) / 2 }]
    set centre_y [expr { ([$pin_box yMin] + [$pin_box yMax]) / 2 }]

    # best margin over one period, then the shortest move
    set best_margin ""
    set best_shift 0
    for { set shift [expr { -$period / 2 }] } { $shift < $period / 2 } { incr shift } {
      set position [expr { $centre_x + $shift }]
      set m3_distance [fk_track_distance $position $m3 $outward]
      set m5_distance [fk_track_distance $position $m5 $outward]
      set margin [expr { min($m3_distance - $m3_reach, $m3_step / 2 - $m3_distance,
        $m5_distance - $m5_reach, $m5_step / 2 - $m5_distance) }]
      if { $best_margin eq "" || $margin > $best_margin
          || ($margin == $best_margin && abs($shift) < abs($best_shift)) } {
        set best_margin $margin
        set best_shift $shift
      }
    }

    # pins onto the nearest M4 track
    set below [fk_track_distance $centre_y $m4 -1]
    set above [fk_track_distance $centre_y $m4 1]
    set shift_y [expr { $below <= $above ? -$below : $above }]

    set x [expr { [$box xMin] + $best_shift }]
    set y [expr { [$box yMin] + $shift_y }]
    if { $x < [$core xMin] || $y < [$core yMin]
        || $x + [$box getDX] > [$core xMax] || $y + [$box getDY] > [$core yMax] } {
      puts "macro_tracks: [$inst getName] would leave the core, left in place"
      continue
    }
    if { $best_shift == 0 && $shift_y == 0 } {
      continue
    }
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr { [lindex [$inst getLocation] 0] + $best_shift }] \
      [expr { [lindex [$inst getLocation] 1] + $shift_y }]
    $inst setPlacementStatus $status
    incr moved
  }
  puts "macro_tracks: $moved macros moved onto the track pattern"
}

fk_align_macros
