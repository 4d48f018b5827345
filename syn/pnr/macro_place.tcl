# Every macro of the platform has its signal pins on the left edge, on M4, at
# three times the M4 pitch, and its own M4 supply straps start 24 nm inside
# that edge. Macros are placed in pairs of columns whose pin edges face each
# other across a channel, with the back edges of neighbouring pairs 1 um
# apart. Each macro is then moved by less than a track so that its pins sit on
# the M4 tracks and half-way between two M5 tracks. The macro placer then
# finds every macro fixed and leaves it where it is.
#
# The router dropped vias onto these pins, or just inside them, and their M4
# ends came within 13 to 36 nm of the supply straps. An M5 blockage over the
# pin edge of every macro keeps the vias out, so each pin is reached on M4
# from outside, with the wire ending where the pin ends.

proc lbv_track_shift {coordinate pattern} {
  lassign $pattern start count step
  return [expr { (($start - $coordinate) % $step + $step) % $step }]
}

proc lbv_first_pin {inst} {
  foreach iterm [$inst getITerms] {
    if { [[$iterm getMTerm] getSigType] ni {POWER GROUND} } {
      return [$iterm getBBox]
    }
  }
}

proc lbv_place_macros {} {
  set block [ord::get_db_block]
  set tech [[ord::get_db] getTech]
  set dbu [$block getDbUnitsPerMicron]

  # SETTINGS
  set channel [expr { round($::env(LBV_MACRO_CHANNEL) * $dbu) }]
  set row_gap [expr { round($::env(LBV_MACRO_ROW_GAP) * $dbu) }]
  set margin [expr { round($::env(LBV_MACRO_MARGIN) * $dbu) }]
  set back_gap [expr { round(1.0 * $dbu) }]
  set keepout [expr { round(0.1 * $dbu) }]

  # MACROS
  set macros {}
  foreach inst [$block getInsts] {
    if { [[$inst getMaster] isBlock] } {
      lappend macros $inst
    }
  }
  set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]
  set count [llength $macros]
  if { $count == 0 } {
    return
  }

  set width 0
  set height 0
  foreach inst $macros {
    set master [$inst getMaster]
    set width [expr { max($width, [$master getWidth]) }]
    set height [expr { max($height, [$master getHeight]) }]
    foreach mterm [$master getMTerms] {
      if { [$mterm getSigType] in {POWER GROUND} } {
        continue
      }
      foreach mpin [$mterm getMPins] {
        foreach shape [$mpin getGeometry] {
          if { [$shape xMin] != 0 } {
            utl::error FLW 910 "[$master getName] has pin [$mterm getName] off its left edge"
          }
        }
      }
    }
  }

  # ARRANGEMENT
  set core [$block getCoreArea]
  set room_x [expr { [$core dx] - 2 * $margin }]
  set room_y [expr { [$core dy] - 2 * $margin }]
  set pair_width [expr { 2 * $width + $channel + $back_gap }]
  set pairs [expr { max(1, $room_x / $pair_width) }]
  set rows [expr { ($count + 2 * $pairs - 1) / (2 * $pairs) }]
  set pairs [expr { ($count + 2 * $rows - 1) / (2 * $rows) }]
  set span_x [expr { $pairs * $pair_width - $back_gap }]
  set span_y [expr { $rows * $height + ($rows - 1) * $row_gap }]
  if { $span_x > $room_x || $span_y > $room_y } {
    utl::error FLW 911 [format "%d macros need %.1f x %.1f um inside the margins, the core leaves %.1f x %.1f um" \
      $count [expr { double($span_x) / $dbu }] [expr { double($span_y) / $dbu }] \
      [expr { double($room_x) / $dbu }] [expr { double($room_y) / $dbu }]]
  }
  set origin_x [expr { [$core xMin] + ([$core dx] - $span_x) / 2 }]
  set origin_y [expr { [$core yMin] + ([$core dy] - $span_y) / 2 }]
  utl::info FLW 912 [format "%d macros in %d rows of %d column pairs, %.1f um channels" \
    $count $rows $pairs [expr { double($channel) / $dbu }]]

  # TRACKS
  set m4_tracks [[$block findTrackGrid [$tech findLayer M4]] getGridPatternY 0]
  set m5 [$tech findLayer M5]
  set m5_tracks [[$block findTrackGrid $m5] getGridPatternX 0]

  # PLACEMENT
  # The left column of a pair is mirrored so that its pins face the channel.
  set index 0
  foreach inst $macros {
    set row [expr { $index / (2 * $pairs) }]
    set slot [expr { $index % (2 * $pairs) }]
    set pair [expr { $slot / 2 }]
    set x [expr { $origin_x + $pair * $pair_width }]
    if { $slot % 2 } {
      set x [expr { $x + $width + $channel }]
      set orient R0
    } else {
      set x [expr { $x + $width - [[$inst getMaster] getWidth] }]
      set orient MY
    }
    set y [expr { $origin_y + $row * ($height + $row_gap) }]

    $inst setOrient $orient
    $inst setLocation $x $y
    set pin [lbv_first_pin $inst]
    set half_step [expr { [lindex $m5_tracks 2] / 2 }]
    set dx [lbv_track_shift [expr { ([$pin xMin] + [$pin xMax]) / 2 + $half_step }] $m5_tracks]
    set dy [lbv_track_shift [expr { ([$pin yMin] + [$pin yMax]) / 2 }] $m4_tracks]
    $inst setLocation [expr { $x + $dx }] [expr { $y + $dy }]
    $inst setPlacementStatus FIRM

    set box [$inst getBBox]
    if { $orient eq "R0" } {
      set edge_x [$box xMin]
      odb::dbObstruction_create $block $m5 $edge_x [$box yMin] [expr { $edge_x + $keepout }] [$box yMax]
    } else {
      set edge_x [$box xMax]
      odb::dbObstruction_create $block $m5 [expr { $edge_x - $keepout }] [$box yMin] $edge_x [$box yMax]
    }
    incr index
  }

  # CHECK
  set off_track 0
  foreach inst $macros {
    foreach iterm [$inst getITerms] {
      if { [[$iterm getMTerm] getSigType] in {POWER GROUND} } {
        continue
      }
      set pin [$iterm getBBox]
      if { [lbv_track_shift [expr { ([$pin yMin] + [$pin yMax]) / 2 }] $m4_tracks] } {
        incr off_track
      }
    }
  }
  if { $off_track } {
    utl::error FLW 913 "$off_track macro pins are off the M4 tracks"
  }
  utl::info FLW 914 "every macro pin is on an M4 track"
}

lbv_place_macros
