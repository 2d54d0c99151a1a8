# Macro pin access

# Keep vias off the register file pins
#
# Each pin is a 24 nm stub that ends 24 nm short of the macro's own M4
# supply rails. The M4 landing of a via on the pin reaches 11 nm past its
# end, and the router left one spacing fault against those rails for each
# such via (5,080 on M4 in the first try). Blocking the cut layers above and
# below the pin column makes the router enter every pin on M4 from outside
# the macro. The router still ran an M5 wire along one pin column and dropped
# a via through the cut block onto a pin, so M5 is blocked over the column
# as well.
#
# Beside the column, V2 and M2 are blocked in a strip 48 nm wide outside the
# macro edge. The router otherwise came down on M3 just outside the cut block
# and turned through a V2 via onto M2, whose end lay 13 nm from the macro's
# M2 blockage, a spacing fault that six rounds of repair did not clear.
set pin_access_outside 24
set pin_access_inside 100
set pin_access_beside 48
set pin_access_count 0
set block [ord::get_db_block]
foreach inst [$block getInsts] {
    if {![[$inst getMaster] isBlock]} {
        continue
    }

    # Gather the pin column and its layer
    set left ""
    set pin_layer ""
    foreach iterm [$inst getITerms] {
        if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
            continue
        }
        set box [$iterm getBBox]
        if {$left eq ""} {
            lassign [list [$box xMin] [$box yMin] [$box xMax] [$box yMax]] left bottom right top
            set pin_layer [[lindex [[lindex [[$iterm getMTerm] getMPins] 0] getGeometry] 0] getTechLayer]
        } else {
            set left [expr {min($left, [$box xMin])}]
            set bottom [expr {min($bottom, [$box yMin])}]
            set right [expr {max($right, [$box xMax])}]
            set top [expr {max($top, [$box yMax])}]
        }
    }
    if {$left eq ""} {
        continue
    }

    # Widen the column into the macro
    set dbu [$block getDbUnitsPerMicron]
    set outside [expr {$pin_access_outside * $dbu / 1000}]
    set inside [expr {$pin_access_inside * $dbu / 1000}]
    if {$left == [[$inst getBBox] xMin]} {
        set strip [list [expr {$left - $outside}] [expr {$bottom - $outside}] \
            [expr {$right + $inside}] [expr {$top + $outside}]]
    } else {
        set strip [list [expr {$left - $inside}] [expr {$bottom - $outside}] \
            [expr {$right + $outside}] [expr {$top + $outside}]]
    }

    # Block the cuts on both sides of the pin layer, and the metal above
    set upper_cut [$pin_layer getUpperLayer]
    set layers [list $upper_cut [$pin_layer getLowerLayer]]
    if {$upper_cut ne "NULL"} {
        lappend layers [$upper_cut getUpperLayer]
    }
    foreach layer $layers {
        if {$layer eq "NULL" || $layer eq ""} {
            continue
        }
        odb::dbObstruction_create $block $layer {*}$strip
    }

    # Block V2 and M2 beside the column, outside the macro
    set beside [expr {$pin_access_beside * $dbu / 1000}]
    if {$left == [[$inst getBBox] xMin]} {
        set side_strip [list [expr {$left - $beside}] [expr {$bottom - $outside}] \
            $left [expr {$top + $outside}]]
    } else {
        set side_strip [list $right [expr {$bottom - $outside}] \
            [expr {$right + $beside}] [expr {$top + $outside}]]
    }
    set lower_cut [[[$pin_layer getLowerLayer] getLowerLayer] getLowerLayer]
    foreach layer [list $lower_cut [$lower_cut getLowerLayer]] {
        odb::dbObstruction_create $block $layer {*}$side_strip
    }
    incr pin_access_count
}
puts "macro_pin_access: cuts blocked at the pins of $pin_access_count macros, V2 and M2 beside them"
