# -----------------------------------------------------------------------------
# synth.tcl
# Synthesis of one top with gatesyn
# -----------------------------------------------------------------------------

lassign $argv top file_list sdc_file out_dir threads

# =============================================================================
# File list
# =============================================================================
# Reads -f, -v, +incdir+ and +define+ lines, with paths from the run folder
proc read_file_list {list_file} {
    set channel [open $list_file r]
    set lines   [split [read $channel] "\n"]
    close $channel

    foreach line $lines {
        set line [string trim [regsub {//.*$} $line ""]]
        if {$line eq ""} {
            continue
        }
        if {[regexp {^-f\s+(\S+)$} $line -> nested]} {
            read_file_list $nested
        } elseif {[regexp {^-v\s+(\S+)$} $line -> library_file]} {
            read_rtl -library_file $library_file
        } elseif {[regexp {^\+incdir\+(.+)$} $line -> folders]} {
            foreach folder [split [string trimright $folders +] +] {
                read_rtl -include $folder
            }
        } elseif {[regexp {^\+define\+(.+)$} $line -> names]} {
            foreach name [split [string trimright $names +] +] {
                read_rtl -define $name
            }
        } elseif {[string match {[-+]*} $line]} {
            error "file list $list_file: option not handled: $line"
        } else {
            read_rtl $line
        }
    }
}

# =============================================================================
# Libraries
# =============================================================================
set_thread_count $threads

# The first Liberty file sets the units, so the cells come before the macros
foreach library $env(SYNTH_LIBS) {
    read_liberty $library
}
foreach lef $env(SYNTH_LEFS) {
    read_lef $lef
}
foreach pattern $env(SYNTH_DONT_USE) {
    set_dont_use $pattern
}
lassign $env(SYNTH_TIE_CELLS) high_cell high_pin low_cell low_pin
set_tie_cells -high [list $high_cell $high_pin] -low [list $low_cell $low_pin]

# =============================================================================
# Design
# =============================================================================
read_rtl -top $top -language 1364-2005 -ignore_assertions
foreach name $env(SYNTH_DEFINES) {
    read_rtl -define $name
}
read_file_list $file_list

# Stored values stay in their polarity, for the equivalence check
set_design_rules -same_polarity
set_reset_inputs $env(SYNTH_RESET)
set_memory_limit $env(SYNTH_MEMORY_LIMIT)
read_sdc $sdc_file

synthesize -stages $out_dir/stages

# =============================================================================
# Reports
# =============================================================================
write_netlist $out_dir/$top.v
report_results                    > $out_dir/results.txt
report_design_area                > $out_dir/area.txt
report_cell_usage                 > $out_dir/cells.txt
report_memories                   > $out_dir/memories.txt
report_estimate -path_count 4     > $out_dir/estimate.txt
# Paths are timed at the period of the constraints, also where a clock that
# is out of reach made synthesis aim at a longer one
report_checks -path_count 5 -as_given > $out_dir/paths.txt
report_checks -path_count 100 -format end -as_given > $out_dir/endpoints.txt
report_checks -slack_max 0 -path_count 10000000 -format end -as_given > $out_dir/violations.txt
report_checks -path_count 10000000 -format end -as_given > $out_dir/slacks.txt
# Paths from register to register alone, which no port budget reaches
report_checks -from [all_registers -clock_pins] -to [all_registers -data_pins] \
    -path_count 5 -as_given > $out_dir/registers.txt
set ideal_slack [worst_slack -as_given]
set ideal_tns   [total_negative_slack -as_given]
report_check_types                > $out_dir/limits.txt
report_self_check                 > $out_dir/self_check.txt

# =============================================================================
# Summary
# =============================================================================
# Five worst paths by the layout estimate and under ideal clocks, with their
# depth in cells
proc read_lines {file_name} {
    set channel [open $file_name r]
    set lines   [split [read $channel] "\n"]
    close $channel
    return $lines
}

# Paths of the estimate, whose first cell is the start register or the
# buffer of the start port
set estimate_slack none
set estimate_paths {}
foreach line [concat [read_lines $out_dir/estimate.txt] {{}}] {
    if {[regexp {^Path from (\S+) to (\S+): .*, slack (-?[0-9.]+)$} $line -> start end slack]} {
        set depth -1
        if {$estimate_slack eq "none" || $slack < $estimate_slack} {
            set estimate_slack $slack
        }
    } elseif {[regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+[0-9]+\s+\S+ \(} $line]} {
        incr depth
    } elseif {$line eq "" && [info exists depth]} {
        lappend estimate_paths [list $slack $depth $start $end]
        unset depth
    }
}
set estimate_paths [lrange [lsort -real -index 0 $estimate_paths] 0 4]

# Paths of a full report, with their depth in cells
proc read_paths {file_name} {
    set paths {}
    foreach line [read_lines $file_name] {
        if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+)} $line -> end slack]} {
            set depth 0
        } elseif {[regexp {^Startpoint (\S+),} $line -> start]} {
        } elseif {[string match "* -> *" $line]} {
            incr depth
        } elseif {[regexp {arrival at} $line]} {
            lappend paths [list $slack $depth $start $end]
        }
    }
    if {[llength $paths] == 0} {
        error "[file tail $file_name] has no path"
    }
    return $paths
}

set paths [read_paths $out_dir/paths.txt]
set register_paths [read_paths $out_dir/registers.txt]

set results [dict create]
foreach line [read_lines $out_dir/results.txt] {
    if {[regexp {^(cells|registers|area|worst slack|total negative slack) (\S+)$} $line -> name value]} {
        dict set results $name $value
    }
}
foreach name {cells registers area "worst slack" "total negative slack"} {
    if {![dict exists $results $name]} {
        error "results.txt has no line for $name"
    }
}
if {$estimate_slack eq "none"} {
    error "estimate.txt has no path"
}

# Endpoints by the first instance below the top, worst first, with the count
# of those that fail
proc endpoints_by_unit {file_name} {
    set units [dict create]
    foreach line [read_lines $file_name] {
        if {[regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)} $line -> end slack start]} {
            set unit [lindex [split $end .] 0]
            if {![string match u_* $unit]} {
                set unit (top)
            }
            if {![dict exists $units $unit]} {
                dict set units $unit [list $slack 0 $start $end]
            }
            if {$slack < 0} {
                dict set units $unit [lreplace [dict get $units $unit] 1 1 \
                    [expr {[lindex [dict get $units $unit] 1] + 1}]]
            }
        } elseif {$line ne "" && ![string match "#*" $line] && $line ne "no path is found"} {
            error "[file tail $file_name]: line not understood: $line"
        }
    }
    return $units
}

set units [endpoints_by_unit $out_dir/violations.txt]
set all_units [endpoints_by_unit $out_dir/slacks.txt]
if {[dict size $all_units] == 0} {
    error "slacks.txt has no endpoint"
}
set failing 0
dict for {unit figures} $all_units {
    incr failing [lindex $figures 1]
    if {[lindex $figures 1] > 0 && ![dict exists $units $unit]} {
        error "violations.txt has no endpoint of $unit"
    }
}

set channel [open $out_dir/summary.txt w]
puts $channel [format "%-22s %s" top $top]
puts $channel [format "%-22s %s" cells [dict get $results cells]]
puts $channel [format "%-22s %s" registers [dict get $results registers]]
puts $channel [format "%-22s %s" "area (um2)" [dict get $results area]]
puts $channel [format "%-22s %s" "slack estimate (ps)" $estimate_slack]
puts $channel [format "%-22s %.4f" "slack ideal (ps)" $ideal_slack]
puts $channel [format "%-22s %s" "slack reg ideal (ps)" [lindex $register_paths 0 0]]
puts $channel [format "%-22s %.4f" "TNS ideal (ps)" $ideal_tns]
puts $channel [format "%-22s %d" "failing ends ideal" $failing]
foreach {title list} [list "by the layout estimate" $estimate_paths "under ideal clocks" $paths \
                         "from register to register under ideal clocks" $register_paths] {
    puts $channel ""
    puts $channel "Worst paths $title"
    puts $channel [format "%-10s %5s  %-40s %s" slack depth start end]
    foreach path $list {
        puts $channel [format "%-10s %5d  %-40s %s" {*}$path]
    }
}
puts $channel ""
puts $channel "Worst endpoint of each unit and its failing endpoints, under ideal clocks"
puts $channel [format "%-12s %-10s %8s  %-40s %s" unit slack failing start end]
foreach unit [lsort [dict keys $all_units]] {
    puts $channel [format "%-12s %-10s %8d  %-40s %s" $unit {*}[dict get $all_units $unit]]
}
close $channel
