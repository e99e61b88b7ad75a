# The register-file macros have their signal pins on M4 along one edge, a
# track from their own M4 supply rails and obstruction. A via dropped onto
# such a pin needs an M4 enclosure and a minimum-area patch that reach those
# shapes, so the router is kept off M5 over each pin column and enters the
# pins on M4 from the side.

set block [ord::get_db_block]
set pin_layer [[ord::get_db_tech] findLayer M4]
set cover_layer [[ord::get_db_tech] findLayer M5]
set margin [expr {[$block micronsToDbu 0.06]}]
set covered 0

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set transform [$inst getTransform]
  set boxes {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach shape [$mpin getGeometry] {
        if {[$shape getTechLayer] ne $pin_layer} {
          continue
        }
        set rect [odb::Rect]
        $rect init [$shape xMin] [$shape yMin] [$shape xMax] [$shape yMax]
        $transform apply $rect
        lappend boxes [list [$rect xMin] [$rect yMin] [$rect xMax] [$rect yMax]]
      }
    }
  }
  if {[llength $boxes] == 0} {
    continue
  }

  # One cover over the pins of each macro edge
  foreach side {left right bottom top} {
    set edge_boxes {}
    set box [$inst getBBox]
    foreach pin_box $boxes {
      lassign $pin_box x0 y0 x1 y1
      switch $side {
        left   { set on_edge [expr {$x0 == [$box xMin]}] }
        right  { set on_edge [expr {$x1 == [$box xMax]}] }
        bottom { set on_edge [expr {$y0 == [$box yMin]}] }
        top    { set on_edge [expr {$y1 == [$box yMax]}] }
      }
      if {$on_edge} {
        lappend edge_boxes $pin_box
      }
    }
    if {[llength $edge_boxes] == 0} {
      continue
    }
    set x0 [tcl::mathfunc::min {*}[lmap b $edge_boxes {lindex $b 0}]]
    set y0 [tcl::mathfunc::min {*}[lmap b $edge_boxes {lindex $b 1}]]
    set x1 [tcl::mathfunc::max {*}[lmap b $edge_boxes {lindex $b 2}]]
    set y1 [tcl::mathfunc::max {*}[lmap b $edge_boxes {lindex $b 3}]]
    odb::dbObstruction_create $block $cover_layer [expr {$x0 - $margin}] [expr {$y0 - $margin}] \
      [expr {$x1 + $margin}] [expr {$y1 + $margin}]
    incr covered
  }
}
puts "Macro pin columns kept free of M5: $covered"
