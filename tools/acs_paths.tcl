# Recursion paths of srg_acs_fwd and srg_acs_bwd
#
# Sourced by synth.tcl when SYN_PATHS names it, with top and out set. Each
# group is the worst path from its starts to its ends, written in full to
# paths.txt and in one line to paths_summary.txt.

if {$top eq "srg_acs_fwd"} {
    set metric alpha_reg
} elseif {$top eq "srg_acs_bwd"} {
    set metric beta_reg
} else {
    error "acs_paths.tcl: $top is not a recursion"
}

set metric_ends [get_pins -quiet "${metric}*/D"]
set partial_ends [get_pins -quiet "*partial_reg*/D"]
if {[llength $metric_ends] == 0 || [llength $partial_ends] == 0} {
    error "acs_paths.tcl: no data pins of $metric or of the partial registers in $top"
}

# Report one group and keep its first endpoint line
#
# A group whose starts match nothing, or that has no path to its ends, is
# listed as such, because the mode reaches the metric registers only in
# some versions of the RTL. Any other report without an endpoint line is an
# error, so no group passes unread.
proc path_group {name starts ends} {
    global out
    if {[llength $starts] == 0} {
        puts "acs_paths.tcl: $name: no start in this design"
        set handle [open $out/paths_summary.txt a]
        puts $handle "$name: no start in this design"
        close $handle
        return
    }
    set file $out/path_$name.txt
    if {$ends eq ""} {
        report_checks -from $starts > $file
    } else {
        report_checks -from $starts -to $ends > $file
    }
    set handle [open $file r]
    set text [read $handle]
    close $handle
    set report [open $out/paths.txt a]
    puts $report "Group $name\n$text"
    close $report
    if {[string equal -nocase [string trim $text] "no path is found"]} {
        puts "acs_paths.tcl: $name: no path"
        set handle [open $out/paths_summary.txt a]
        puts $handle "$name: no path"
        close $handle
        return
    }
    if {![regexp -line {^Endpoint (\S+), slack (\S+)$} $text -> end slack]} {
        error "acs_paths.tcl: $name: no endpoint with a slack in $file"
    }
    regexp -line {^Startpoint (\S+),} $text -> start
    set line [format "%s: slack %s ps, %s to %s" $name $slack $start $end]
    puts "acs_paths.tcl: $line"
    set handle [open $out/paths_summary.txt a]
    puts $handle $line
    close $handle
}

close [open $out/paths.txt w]
close [open $out/paths_summary.txt w]

# Groups of the recursion step
path_group loop [get_cells -quiet "${metric}*"] $metric_ends
path_group mode [get_ports psk8] $metric_ends
path_group cycle [get_cells -quiet {half_reg* select_*_reg*}] $metric_ends
path_group five_way [get_cells -quiet "*partial_reg*"] $metric_ends
path_group gamma [get_ports s_gamma*] $metric_ends
path_group into_partial [concat [all_inputs -no_clocks] [all_registers -clock_pins]] $partial_ends
path_group mode_port [get_ports psk8] ""
