# ============================================================================
# pnr_macro_access.tcl : macro pins entered along their own track
# ============================================================================

# The fakeram signal pins are short M4 stubs at the macro edge. A via
# dropped onto one from M5 leaves too little M4 for the minimum area, and
# the router then patches the pin inward, against the macro's M4 power
# stripes and its obstruction. The cut layer above each signal pin is
# therefore obstructed, so that every pin is entered by a wire on its own
# track from outside the macro.
#
# Each obstruction is a line 2 nm wide on a track of the layer above whose
# via would overlap or abut the pin. A via on the next track outside the
# pin then keeps the cut spacing to it, where an obstruction over the whole
# pin would take that track as well.

set block [ord::get_db_block]
set obstructions 0
set tracks [dict create]

foreach inst [$block getInsts] {
  if {![[$inst getMaster] isBlock]} {
    continue
  }
  set transform [$inst getTransform]

  foreach iterm [$inst getITerms] {
    set mterm [$iterm getMTerm]
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }

    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        # Pin, cut and landing layers
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        set cut [$layer getUpperLayer]
        if {$cut eq "NULL"} {
          continue
        }
        set upper [$cut getUpperLayer]
        if {$upper eq "NULL"} {
          continue
        }
        set vertical [expr {[$upper getDirection] eq "VERTICAL"}]

        # Tracks of the landing layer across the pin
        set name [$upper getName]
        if {![dict exists $tracks $name]} {
          set grid [$block findTrackGrid $upper]
          if {$grid eq "NULL"} {
            dict set tracks $name {}
          } elseif {$vertical} {
            dict set tracks $name [$grid getGridX]
          } else {
            dict set tracks $name [$grid getGridY]
          }
        }

        # Obstruction on each track whose via would overlap or abut the pin
        set rect [$box getBox]
        $transform apply $rect
        set half [expr {[$upper getWidth] / 2}]
        if {$vertical} {
          set low [$rect xMin]
          set high [$rect xMax]
        } else {
          set low [$rect yMin]
          set high [$rect yMax]
        }
        foreach track [dict get $tracks $name] {
          if {$track < $low - $half || $track > $high + $half} {
            continue
          }
          if {$vertical} {
            odb::dbObstruction_create $block $cut [expr {$track - 1}] [$rect yMin] \
              [expr {$track + 1}] [$rect yMax]
          } else {
            odb::dbObstruction_create $block $cut [$rect xMin] [expr {$track - 1}] \
              [$rect xMax] [expr {$track + 1}]
          }
          incr obstructions
        }
      }
    }
  }
}

puts "macro pin access: $obstructions via obstructions over macro signal pins"
