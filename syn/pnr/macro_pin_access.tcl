# Routing blockage above the edge pins of the register-file macros

# fakeregfile_128x64 has its signal pins on M4 at one side edge, and its M4
# blockage stops 0.1 um short of that edge while its VDD and VSS stripes reach
# to 0.048 um from it. We block the layer above the pin column, so the router
# enters each pin along its own M4 track from outside the macro. A via dropped
# onto a pin from above needs a wider M4 landing and a min-area patch, and those
# reach into the uncovered strip and short the stripes.

set block [ord::get_db_block]

foreach master_name $::env(FDL_EDGE_PIN_MACROS) {
  set master [[ord::get_db] findMaster $master_name]
  if {$master eq "NULL"} {
    continue
  }

  # Column of the signal pins
  set pin_layer ""
  set column_min ""
  set column_max ""
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set pin_layer [$box getTechLayer]
        if {$column_min eq "" || [$box xMin] < $column_min} {
          set column_min [$box xMin]
        }
        if {$column_max eq "" || [$box xMax] > $column_max} {
          set column_max [$box xMax]
        }
      }
    }
  }
  if {$pin_layer eq ""} {
    error "macro_pin_access: $master_name has no signal pins"
  }

  set tech [$pin_layer getTech]
  set blocked_layer [$tech findRoutingLayer [expr {[$pin_layer getRoutingLevel] + 1}]]
  set margin [$blocked_layer getWidth]

  # One blockage a macro, widened by a wire width on each side
  set count 0
  foreach inst [$block getInsts] {
    if {[$inst getMaster] ne $master} {
      continue
    }
    set column [odb::Rect]
    $column init [expr {$column_min - $margin}] 0 [expr {$column_max + $margin}] [$master getHeight]
    [$inst getTransform] apply $column
    set obstruction [odb::dbObstruction_create $block $blocked_layer \
      [$column xMin] [$column yMin] [$column xMax] [$column yMax]]
    # The blockage stands for no metal, so only minimum-width spacing applies to it
    $obstruction setEffectiveWidth $margin
    incr count
  }
  puts "macro_pin_access: [$blocked_layer getName] blocked over the pins of $count $master_name"
}
