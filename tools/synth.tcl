# Synthesis of one build
#
# Run as `gatesyn tools/synth.tcl`. The make function syn_run passes its
# settings in the environment: SYN_TOP, SYN_FILES (sources and .f lists),
# SYN_SDC, SYN_LIBS (macros last), SYN_DONT_USE, SYN_THREADS and SYN_OUT,
# and SYN_KEEP, SYN_AREA_UNITS and SYN_PATH_GROUPS where they are set.
# SYN_STAGES, where set, names a folder for the stage files that the
# equivalence checker takes as hints.

# Expand a file list
#
# Takes what the project's lists hold: sources, +incdir+, +define+, comments
# and nested -f lists. Anything else is refused, so a list never loses a
# word without notice.
proc expand_list {path} {
    global sources includes defines
    set handle [open $path r]
    set text [read $handle]
    close $handle
    set words {}
    foreach line [split $text "\n"] {
        regsub {//.*$|#.*$} $line "" line
        foreach word [regexp -all -inline {\S+} $line] {
            lappend words $word
        }
    }
    for {set index 0} {$index < [llength $words]} {incr index} {
        set word [lindex $words $index]
        if {$word eq "-f"} {
            incr index
            expand_word [lindex $words $index]
        } else {
            expand_word $word
        }
    }
}

proc expand_word {word} {
    global sources includes defines
    if {[string match "+incdir+*" $word]} {
        foreach dir [lrange [split $word "+"] 2 end] {
            if {$dir ne ""} {
                lappend includes $dir
            }
        }
    } elseif {[string match "+define+*" $word]} {
        foreach define [lrange [split $word "+"] 2 end] {
            if {$define eq ""} {
                continue
            }
            if {[string first "=" $define] < 0} {
                append define "=1"
            }
            lappend defines $define
        }
    } elseif {[string match "*.f" $word]} {
        expand_list $word
    } elseif {[string match "-*" $word] || [string match "+*" $word]} {
        error "synth.tcl: option $word in a file list is not understood"
    } else {
        lappend sources $word
    }
}

foreach name {SYN_TOP SYN_FILES SYN_SDC SYN_LIBS SYN_OUT} {
    if {![info exists env($name)] || $env($name) eq ""} {
        error "synth.tcl: $name is not set"
    }
}

set top $env(SYN_TOP)
set out $env(SYN_OUT)
set sources {}
set includes {}
set defines {}

foreach word $env(SYN_FILES) {
    expand_word $word
}

# Libraries and barred cells
if {[info exists env(SYN_THREADS)] && $env(SYN_THREADS) ne ""} {
    set_thread_count $env(SYN_THREADS)
}
foreach lib $env(SYN_LIBS) {
    read_liberty $lib
}
if {[info exists env(SYN_DONT_USE)] && $env(SYN_DONT_USE) ne ""} {
    set_dont_use $env(SYN_DONT_USE)
}

# Keep the named units apart with the ports of their text
#
# SYN_KEEP lists modules that are built in place and written as modules of
# their own, so the equivalence check can take the design unit by unit.
if {[info exists env(SYN_KEEP)] && $env(SYN_KEEP) ne ""} {
    set_keep_hierarchy -in_place $env(SYN_KEEP)
}

# Keep the units of the area report
#
# SYN_AREA_UNITS lists modules that stay modules of their own while constants
# still pass into them, so a tied input removes the same logic as in the flat
# build. report_cell_usage then gives each of them its own cells, which
# tools/syn_report.py adds up by unit.
if {[info exists env(SYN_AREA_UNITS)] && $env(SYN_AREA_UNITS) ne ""} {
    set_keep_hierarchy $env(SYN_AREA_UNITS)
}

# Read and constrain the design
set options [list -top $top]
foreach dir $includes {
    lappend options -include $dir
}
foreach define $defines {
    lappend options -define $define
}
read_rtl {*}$options {*}$sources
set_design_rules -same_polarity
read_sdc $env(SYN_SDC)

# Build and report
if {[info exists env(SYN_STAGES)] && $env(SYN_STAGES) ne ""} {
    file mkdir $env(SYN_STAGES)
    synthesize -stages $env(SYN_STAGES)
} else {
    synthesize
}
report_results > $out/results.txt
report_checks -path_count 20 > $out/timing.txt
report_checks -path_count 200 -format end > $out/endpoints.txt
report_estimate -path_count 4 > $out/estimate.txt
report_cell_usage > $out/cells.txt
report_design_area > $out/area.txt
report_memories > $out/memories.txt

# Port paths, the worst from each input and to each output
#
# Logic outside the block takes part of the cycle at every port, so a port
# path gets less time than a path between registers. Each input is listed by
# its worst path to any end (macro pins included), to a register and straight
# to an output.
proc port_names {ports} {
    set names {}
    foreach port $ports {
        regsub {\[[0-9]+\]$} [get_full_name $port] "" name
        if {[lsearch -exact $names $name] < 0} {
            lappend names $name
        }
    }
    return $names
}

close [open $out/ports.txt w]
foreach name [port_names [all_inputs -no_clocks]] {
    puts "synth.tcl: paths from $name"
    report_checks -from [get_ports $name] >> $out/ports.txt
    report_checks -from [get_ports $name] -to [all_registers -data_pins] >> $out/ports.txt
    report_checks -from [get_ports $name] -to [all_outputs] >> $out/ports.txt
}
foreach name [port_names [all_outputs]] {
    puts "synth.tcl: paths to $name"
    report_checks -to [get_ports $name] >> $out/ports.txt
}

write_netlist $out/$top.v

# Worst path of each named group
#
# SYN_PATH_GROUPS names a file with one group a line: its name, then "from"
# and "to", each with patterns of register or port names whose levels are
# joined by dots. A dot also matches the slash at the border of a kept module.
# Each group gets a section in group_paths.txt, apart from the paths.txt of
# a SYN_PATHS script. A pattern that finds nothing is
# written into its section, and tools/syn_report.py fails on it, as on a
# section that is missing, cut short or without a path.
proc group_objects {patterns} {
    set objects {}
    set missing {}
    foreach pattern $patterns {
        set found [get_cells -quiet [string map {. ?} $pattern]]
        if {[llength $found] == 0} {
            set found [get_ports -quiet $pattern]
        }
        if {[llength $found] == 0} {
            lappend missing $pattern
        }
        foreach object $found {
            lappend objects $object
        }
    }
    return [list $objects $missing]
}

proc write_line {path text} {
    set handle [open $path a]
    puts $handle $text
    close $handle
}

close [open $out/group_paths.txt w]
if {[info exists env(SYN_PATH_GROUPS)] && $env(SYN_PATH_GROUPS) ne ""} {
    set handle [open $env(SYN_PATH_GROUPS) r]
    set text [read $handle]
    close $handle
    foreach line [split $text "\n"] {
        regsub {#.*$} $line "" line
        set words [regexp -all -inline {\S+} $line]
        if {[llength $words] == 0} {
            continue
        }
        set name [lindex $words 0]
        set side ""
        set patterns [dict create from {} to {}]
        foreach word [lrange $words 1 end] {
            if {$word eq "from" || $word eq "to"} {
                set side $word
            } elseif {$side eq ""} {
                error "synth.tcl: group $name has the pattern $word before from or to"
            } else {
                dict lappend patterns $side $word
            }
        }
        puts "synth.tcl: worst path of group $name"
        write_line $out/group_paths.txt "=== group $name ==="
        set options {}
        set missing {}
        foreach side {from to} {
            if {[llength [dict get $patterns $side]] == 0} {
                continue
            }
            lassign [group_objects [dict get $patterns $side]] objects unmatched
            foreach pattern $unmatched {
                lappend missing $pattern
                write_line $out/group_paths.txt "no object matches $side pattern $pattern"
            }
            lappend options -$side $objects
        }
        if {[llength $missing] == 0} {
            report_checks {*}$options -path_count 1 >> $out/group_paths.txt
        }
        write_line $out/group_paths.txt "=== end of group $name ==="
    }
}
report_results
