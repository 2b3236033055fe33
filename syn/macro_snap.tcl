# Macro pin edges against the routing tracks, run as the flow's
# POST_MACRO_PLACE_TCL hook
#
# The RAM macros have their pins on one vertical edge, as small squares on a
# horizontal layer, and the layer below is blocked over the whole macro. In
# the first full-size layout of fbk_inv one register file kept 57 router
# violations on the wires into its pins, all on that edge, while a register
# file beside it, at the same height and in the same orientation, routed
# clean. The first vertical track of the layer below lay 27 nm outside the
# failing edge and 25 nm outside the clean one. Moved 9 nm to the right, to
# put that track 18 nm out, half the pitch, the failing macro routed clean as
# well. We have not found which spacing rule the wires broke, so every macro
# is moved by under one pitch to put its pin edge midway between two tracks,
# which keeps all of them alike.

set block [ord::get_db_block]
set tech [ord::get_db_tech]

# Track origin and pitch of a vertical layer
proc vertical_tracks {block layer} {
  set grid [$block findTrackGrid $layer]
  if {$grid eq "NULL" || $grid eq ""} {
    return {}
  }
  set xs [$grid getGridX]
  if {[llength $xs] < 2} {
    return {}
  }
  return [list [lindex $xs 0] [expr {[lindex $xs 1] - [lindex $xs 0]}]]
}

# Routing layer a number of levels above a layer (below if negative), or none
proc layer_at {tech layer levels} {
  set level [expr {[$layer getRoutingLevel] + $levels}]
  foreach candidate [$tech getLayers] {
    if {[$candidate getType] eq "ROUTING" && [$candidate getRoutingLevel] == $level} {
      return $candidate
    }
  }
  return ""
}

# Distance from a pin edge into the macro to the first track of a grid
proc inside_track {edge side origin pitch} {
  if {$side eq "left"} {
    return [expr {($origin - $edge) % $pitch}]
  }
  return [expr {($edge - $origin) % $pitch}]
}

# With FBK_SNAP_ABOVE set, the layer above the pins is lined up as well.
# In fbk_inv two register files with a track of that layer 9 nm inside the
# pin edge, over the 24 nm pins, kept about 230 router violations each, on
# wires that ran into the macro's power straps 48 nm inside. A third, with
# the tracks 3 nm outside and 45 nm inside, routed clean. The two of
# fbk_egress, with a track 3 nm inside, kept 565 between them. Among the
# positions that keep the pin edge midway between the tracks below, we take
# the one whose first track of the layer above lies farthest inside the edge.
set snap_above [expr {[info exists ::env(FBK_SNAP_ABOVE)] && $::env(FBK_SNAP_ABOVE)}]

set moved 0
foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set box [$inst getBBox]

  # Pin edge and layer, from the first signal pin on a horizontal layer
  set side ""
  foreach iterm [$inst getITerms] {
    if {[[$iterm getMTerm] getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [[$iterm getMTerm] getMPins] {
      foreach geometry [$mpin getGeometry] {
        set layer [$geometry getTechLayer]
        if {$layer eq "NULL" || [$layer getDirection] ne "HORIZONTAL"} {
          continue
        }
        set pin [$iterm getBBox]
        if {[$pin xMax] == [$box xMax]} {
          set side right
        } elseif {[$pin xMin] == [$box xMin]} {
          set side left
        }
        break
      }
      break
    }
    if {$side ne ""} {
      break
    }
  }
  if {$side eq ""} {
    puts "macro_snap: [$inst getName] has no pins on a vertical edge, left in place"
    continue
  }

  set below [layer_at $tech $layer -1]
  set tracks [expr {$below eq "" ? {} : [vertical_tracks $block $below]}]
  if {$tracks eq {}} {
    puts "macro_snap: no vertical tracks below [$layer getName], [$inst getName] left in place"
    continue
  }
  lassign $tracks origin pitch
  set gap [expr {$pitch / 2}]

  # Shift that puts the pin edge half a pitch from the tracks
  if {$side eq "right"} {
    set edge [$box xMax]
    set wanted [expr {($origin - $gap - $edge) % $pitch}]
  } else {
    set edge [$box xMin]
    set wanted [expr {($origin + $gap - $edge) % $pitch}]
  }
  if {$wanted > $pitch / 2} {
    set wanted [expr {$wanted - $pitch}]
  }

  # Track of the layer above, farthest inside the edge
  set above [layer_at $tech $layer 1]
  set above_tracks [expr {$above eq "" ? {} : [vertical_tracks $block $above]}]
  if {$snap_above && $above_tracks ne {}} {
    lassign $above_tracks above_origin above_pitch
    set best $wanted
    set best_inside [inside_track [expr {$edge + $wanted}] $side $above_origin $above_pitch]
    for {set step 1} {$step * $pitch < 2 * $above_pitch} {incr step} {
      foreach shift [list [expr {$wanted + $step * $pitch}] [expr {$wanted - $step * $pitch}]] {
        set inside [inside_track [expr {$edge + $shift}] $side $above_origin $above_pitch]
        if {$inside > $best_inside || ($inside == $best_inside && abs($shift) < abs($best))} {
          set best $shift
          set best_inside $inside
        }
      }
    }
    set wanted $best
  }
  if {$wanted == 0} {
    continue
  }

  set status [$inst getPlacementStatus]
  $inst setPlacementStatus UNPLACED
  $inst setLocation [expr {[$box xMin] + $wanted}] [$box yMin]
  $inst setPlacementStatus $status
  incr moved
}
puts "macro_snap: $moved macros moved to put their pin edge midway between two tracks"
