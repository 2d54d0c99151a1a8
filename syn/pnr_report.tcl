# Sign-off figures

# Time each corner apart
#
# The flow's own summary merges the corners, so the worst and total slack of
# each are summed here from the end report of its violating paths. A line of
# that report that does not parse stops the step.
proc pnr_report_slack {corner delay} {
    set file_name $::env(REPORTS_DIR)/6_${corner}_${delay}_ends.rpt
    report_checks -path_delay $delay -scenes $corner -group_path_count 1000000 \
        -endpoint_path_count 1 -slack_max 0 -format end -digits 3 > $file_name
    set handle [open $file_name r]
    set total 0.0
    set count 0
    set in_table 0
    while {[gets $handle line] >= 0} {
        if {[regexp {^-{10,}} $line]} {
            set in_table 1
            continue
        }

        # Each path group ends its table with a blank line
        if {[string trim $line] eq ""} {
            set in_table 0
            continue
        }
        if {!$in_table} {
            continue
        }
        if {![regexp {\s(-?[0-9]+\.[0-9]+)\s+\(VIOLATED\)\s*$} $line -> slack]} {
            close $handle
            error "pnr_report: cannot read '$line' in $file_name"
        }
        set total [expr {$total + $slack}]
        incr count
    }
    close $handle

    # Take the worst over the path groups
    set worst_name $::env(REPORTS_DIR)/6_${corner}_${delay}_worst.rpt
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
        -format full_clock_expanded -digits 3 > $worst_name
    set worst ""
    set handle [open $worst_name r]
    while {[gets $handle line] >= 0} {
        if {[regexp {^\s*(-?[0-9.]+)\s+slack} $line -> value]
            && ($worst eq "" || $value < $worst)} {
            set worst $value
        }
    }
    close $handle
    if {$worst eq ""} {
        error "pnr_report: no slack line in $worst_name"
    }
    return [list $worst $total $count]
}

set pnr_report_lines {}
set pnr_report_misses {}
foreach corner {WC BC} {
    if {$corner ni $::env(CORNERS)} {
        error "pnr_report: corner $corner is not in CORNERS"
    }
}
foreach corner $::env(CORNERS) {
    foreach {delay kind} {max setup min hold} {
        lassign [pnr_report_slack $corner $delay] worst total count
        lappend pnr_report_lines [format "%-4s %-6s worst %9.3f ps  total %12.3f ps  failing ends %d" \
            $corner $kind $worst $total $count]
        if {$worst < 0 || $count > 0} {
            lappend pnr_report_misses [format "%s %s slack %.3f ps at %d ends" $corner $kind $worst $count]
        }
    }
}

# Count the routed nets
#
# A net needs wire where it joins two or more pins, ports counted.
set nets_to_route 0
set nets_routed 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
        continue
    }
    incr nets_to_route
    if {[$net getWire] ne "NULL"} {
        incr nets_routed
    }
}
lappend pnr_report_lines "nets routed $nets_routed of $nets_to_route"
if {$nets_to_route == 0 || $nets_routed < $nets_to_route} {
    lappend pnr_report_misses "[expr {$nets_to_route - $nets_routed}] of $nets_to_route nets not routed"
}

# Count the faults of a rule check report
proc pnr_report_faults {file_name} {
    if {![file readable $file_name]} {
        error "pnr_report: no rule check report $file_name"
    }
    set faults 0
    set handle [open $file_name r]
    while {[gets $handle line] >= 0} {
        if {[regexp {^\s*violation type} $line]} {
            incr faults
        }
    }
    close $handle
    return $faults
}

# Take the faults that detail routing left
#
# Its report also counts a wire or via in the cut blocks that
# macro_pin_access.tcl places at the macro pins.
set route_faults [pnr_report_faults $::env(REPORTS_DIR)/5_route_drc.rpt]
lappend pnr_report_lines "router faults after detail routing $route_faults"
if {$route_faults != 0} {
    lappend pnr_report_misses "$route_faults router faults after detail routing"
}

# Check the routed layout again
#
# The timing repair after detail routing routes nets again, so the fault
# report of the router's own pass is not the last word. This checks as the
# router does, with the obstructions of the flow removed.
set drc_name $::env(REPORTS_DIR)/6_route_drc.rpt
drt::check_drc -output_file $drc_name -fixed_pairs off
set faults [pnr_report_faults $drc_name]
lappend pnr_report_lines "router faults $faults"
if {$faults != 0} {
    lappend pnr_report_misses "$faults router faults in the final layout"
}

# Count the cells of the hold repairs
#
# Match the last part of the name, because a netlist that keeps the units
# places the repair cells of a unit under its instance (u_regs/hold12).
set hold_cells 0
foreach inst [[ord::get_db_block] getInsts] {
    if {[string match hold* [lindex [split [$inst getName] /] end]]} {
        incr hold_cells
    }
}
lappend pnr_report_lines "hold cells $hold_cells"

set handle [open $::env(REPORTS_DIR)/6_signoff.rpt w]
foreach line $pnr_report_lines {
    puts "pnr_report: $line"
    puts $handle $line
}
close $handle

# Fail the step on any miss
#
# The report is written first, so the figures of a failing layout can still
# be read.
if {[llength $pnr_report_misses] > 0} {
    error "pnr_report: FAILED: [join $pnr_report_misses {, }]"
}
puts "pnr_report: setup and hold met at every corner, every net routed, no router fault"
