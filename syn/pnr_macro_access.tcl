# ============================================================================
# pnr_macro_access.tcl : macro pins entered along their own track
# ============================================================================

# The fakeram signal pins are short M4 stubs at the macro edge. A via
# dropped onto one from M5 leaves too little M4 for the minimum area, and
# the router then patches the pin inward, against the macro's M4 power
# stripes and its obstruction. The cut layer above each signal pin is
# therefore obstructed, so that every pin is entered by a wire on its own
# track from outside the macro.

set block [ord::get_db_block]
set obstructions 0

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
        set layer [$box getTechLayer]
        if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
          continue
        }
        set cut [$layer getUpperLayer]
        if {$cut eq "NULL"} {
          continue
        }
        set rect [$box getBox]
        $transform apply $rect
        odb::dbObstruction_create $block $cut \
          [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]
        incr obstructions
      }
    }
  }
}

puts "macro pin access: $obstructions via obstructions over macro signal pins"
