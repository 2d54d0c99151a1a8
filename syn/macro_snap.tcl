# Macro pin alignment

# Snap each macro so that its pins sit on routing tracks
#
# The register file pins are 24 nm squares on M4 at the macro edge, three
# tracks apart. The macro placer lines them up with the M4 tracks but not
# with the M5 tracks above, so each macro is moved by under half a track to
# put the pin centres on both. The shift stays well inside the halo. This
# alone did not clear the router faults at the pins (macro_pin_access.tcl).
proc macro_snap_grid {layer axis} {
    set grid [[ord::get_db_block] findTrackGrid $layer]
    if {$grid eq "NULL"} {
        error "macro_snap: no tracks on [$layer getName]"
    }
    if {$axis eq "y"} {
        set lines [$grid getGridY]
    } else {
        set lines [$grid getGridX]
    }
    return [list [lindex $lines 0] [expr {[lindex $lines 1] - [lindex $lines 0]}]]
}

proc macro_snap_shift {coordinate grid} {
    lassign $grid origin step
    set offset [expr {($coordinate - $origin) % $step}]
    if {$offset > $step / 2} {
        return [expr {$step - $offset}]
    }
    return [expr {-$offset}]
}

# Find a signal pin of a macro and its layer
proc macro_snap_pin {inst} {
    foreach iterm [$inst getITerms] {
        if {[[$iterm getMTerm] getSigType] ne "SIGNAL"} {
            continue
        }
        foreach mpin [[$iterm getMTerm] getMPins] {
            foreach box [$mpin getGeometry] {
                set layer [$box getTechLayer]
                if {$layer ne "NULL" && [$layer getType] eq "ROUTING"} {
                    return [list $iterm $layer]
                }
            }
        }
    }
    return {}
}

set macro_snap_count 0
foreach inst [[ord::get_db_block] getInsts] {
    if {![[$inst getMaster] isBlock]} {
        continue
    }
    set found [macro_snap_pin $inst]
    if {$found eq ""} {
        continue
    }
    lassign $found iterm layer

    # Pick the track axes from the pin layer direction
    set above [[ord::get_db_tech] findRoutingLayer [expr {[$layer getRoutingLevel] + 1}]]
    if {[$layer getDirection] eq "HORIZONTAL"} {
        set grid_y [macro_snap_grid $layer y]
        set grid_x [macro_snap_grid $above x]
    } else {
        set grid_x [macro_snap_grid $layer x]
        set grid_y [macro_snap_grid $above y]
    }

    # Move the pin centre onto the nearest crossing
    set box [$iterm getBBox]
    set center_x [expr {([$box xMin] + [$box xMax]) / 2}]
    set center_y [expr {([$box yMin] + [$box yMax]) / 2}]
    set shift_x [macro_snap_shift $center_x $grid_x]
    set shift_y [macro_snap_shift $center_y $grid_y]
    lassign [$inst getLocation] origin_x origin_y
    set status [$inst getPlacementStatus]
    $inst setPlacementStatus PLACED
    $inst setLocation [expr {$origin_x + $shift_x}] [expr {$origin_y + $shift_y}]
    $inst setPlacementStatus $status
    puts "macro_snap: [$inst getName] [$inst getOrient] moved by $shift_x $shift_y"
    incr macro_snap_count
}
puts "macro_snap: $macro_snap_count macros on the track grid"
