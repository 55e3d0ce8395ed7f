# =============================================================================
# macro_pin_strips.tcl : keep vias out of open strips beside macro pins
# =============================================================================

# Some macro abstracts (fakeregfile_128x64) leave the pin layer open for
# 0.1 um inside the pin edge, beside their power stripes, which start 0.024 um
# behind the pins. The router drops vias into that strip to reach pins off
# its track grid and then cannot space the landing from the stripes. Each
# such strip, from the pins' inner edge to the obstruction, is blocked on the
# cut layer above the pin layer, so the pins are reached on the pin itself or
# from outside the macro. Runs after macro placement.

# -----------------------------------------------------------------------------
# Geometry
# -----------------------------------------------------------------------------

proc strip_box_rect {box} {
  return [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]]
}

# a rectangle of the master placed at the instance's orientation and origin
proc strip_place_rect {rect width height orient x0 y0} {
  lassign $rect x1 y1 x2 y2
  switch $orient {
    R0      { set placed [list $x1 $y1 $x2 $y2] }
    MX      { set placed [list $x1 [expr {$height - $y2}] $x2 [expr {$height - $y1}]] }
    MY      { set placed [list [expr {$width - $x2}] $y1 [expr {$width - $x1}] $y2] }
    R180    { set placed [list [expr {$width - $x2}] [expr {$height - $y2}] \
                               [expr {$width - $x1}] [expr {$height - $y1}]] }
    default { error "macro_pin_strips: orientation $orient is not handled" }
  }
  lassign $placed x1 y1 x2 y2
  return [list [expr {$x1 + $x0}] [expr {$y1 + $y0}] [expr {$x2 + $x0}] [expr {$y2 + $y0}]]
}

# -----------------------------------------------------------------------------
# Open strips of one master
# -----------------------------------------------------------------------------

# Returns {layer x1 y1 x2 y2} in master coordinates for each routing layer
# whose obstruction stops short of the left or right macro edge.
proc strip_list {master} {
  set width [$master getWidth]
  set height [$master getHeight]

  # obstruction extent by layer
  array set obs {}
  foreach box [$master getObstructions] {
    set layer [$box getTechLayer]
    if {$layer eq "NULL" || [$layer getType] ne "ROUTING"} {
      continue
    }
    set name [$layer getName]
    lassign [strip_box_rect $box] x1 y1 x2 y2
    if {[info exists obs($name)]} {
      lassign $obs($name) a b c d
      set x1 [expr {min($a, $x1)}]
      set y1 [expr {min($b, $y1)}]
      set x2 [expr {max($c, $x2)}]
      set y2 [expr {max($d, $y2)}]
    }
    set obs($name) [list $x1 $y1 $x2 $y2]
  }

  # signal pin depth from each edge by layer
  array set left {}
  array set right {}
  foreach mterm [$master getMTerms] {
    if {[$mterm getSigType] in {POWER GROUND}} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        set layer [$box getTechLayer]
        if {$layer eq "NULL"} {
          continue
        }
        set name [$layer getName]
        lassign [strip_box_rect $box] x1 y1 x2 y2
        if {$x1 == 0 && (![info exists left($name)] || $x2 > $left($name))} {
          set left($name) $x2
        }
        if {$x2 == $width && (![info exists right($name)] || $x1 < $right($name))} {
          set right($name) $x1
        }
      }
    }
  }

  set strips {}
  foreach name [array names obs] {
    lassign $obs($name) x1 y1 x2 y2
    if {$x1 > 0} {
      set from [expr {[info exists left($name)] ? $left($name) : 0}]
      if {$from < $x1} {
        lappend strips [list $name $from 0 $x1 $height]
      }
    }
    if {$x2 < $width} {
      set to [expr {[info exists right($name)] ? $right($name) : $width}]
      if {$x2 < $to} {
        lappend strips [list $name $x2 0 $to $height]
      }
    }
  }
  return $strips
}

# -----------------------------------------------------------------------------
# Blockages
# -----------------------------------------------------------------------------

set strip_block [ord::get_db_block]
set strip_tech [ord::get_db_tech]
set strip_count 0

foreach inst [$strip_block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  set bbox [$inst getBBox]
  foreach strip [strip_list $master] {
    lassign $strip name x1 y1 x2 y2
    set cut [[$strip_tech findLayer $name] getUpperLayer]
    if {$cut eq "NULL" || [$cut getType] ne "CUT"} {
      continue
    }
    lassign [strip_place_rect [list $x1 $y1 $x2 $y2] [$master getWidth] [$master getHeight] \
      [$inst getOrient] [$bbox xMin] [$bbox yMin]] x1 y1 x2 y2
    odb::dbObstruction_create $strip_block $cut $x1 $y1 $x2 $y2
    incr strip_count
  }
}

puts "macro_pin_strips: $strip_count cut blockages beside macro pins"
