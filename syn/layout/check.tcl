source $::env(SCRIPTS_DIR)/load.tcl

# DESIGN
# The flow's own copy of the constraints is not read, so that no exception it picked up on the
# way reaches the final timing. Only the stated constraints apply, behind the clock tree.
source_env_var_if_exists PLATFORM_TCL
source $::env(SCRIPTS_DIR)/read_liberty.tcl
read_db $::env(RESULTS_DIR)/6_final.odb
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
if {[file exists $::env(PLATFORM_DIR)/derate.tcl]} {
    source $::env(PLATFORM_DIR)/derate.tcl
}
source $::env(PLATFORM_DIR)/setRC.tcl

set report [open $::env(LAYOUT_CHECK_REPORT) w]
proc put {line} {
    global report
    puts $report $line
    puts $line
}

# The router's reports and the final DRC check list one violation per block that starts with
# its type. Any other line means the format has changed, so it stops the check.
proc count_violations {path} {
    set count 0
    set in [open $path]
    while {[gets $in line] >= 0} {
        set line [string trim $line]
        if {[string match "violation type:*" $line]} {
            incr count
        } elseif {$line ne "" && ![regexp {^(srcs:|bbox =|comment:|congestion information:)} $line]} {
            close $in
            error "unexpected line in $path: $line"
        }
    }
    close $in
    return $count
}

# ROUTING
# A net of two pins or more with no wire is unrouted unless its pins abut. Clock nets count.
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
    if {$pins > 1 && [$net getWire] eq "NULL" && ![$net isConnectedByAbutment]} {
        incr unrouted
        if {$unrouted <= 10} {
            puts "unrouted: [$net getName]"
        }
    }
}
put [format "%-10s %d" unrouted $unrouted]

# DRC
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
    error "the router wrote no DRC report $drc_file"
}
put [format "%-10s %d" drc [count_violations $drc_file]]

# The final database is checked again, because fill and the steps after routing change it.
set final_drc_file $::env(REPORTS_DIR)/6_check_drc.rpt
drt::check_drc -output_file $final_drc_file
put [format "%-10s %d" final_drc [count_violations $final_drc_file]]

# EXTRACTION
# The final database is extracted again, because the flow's parasitics can be older than its
# last change to the wires.
define_process_corner -ext_model_index 0 X
extract_parasitics -ext_model_file $::env(RCX_RULES)
write_spef $::env(RESULTS_DIR)/6_check.spef
read_spef $::env(RESULTS_DIR)/6_check.spef

# TIMING
# A slack beyond a microsecond is the timer's infinity, which means that no path of that kind
# is timed at that corner.
foreach corner {WC BC} {
    set scene [sta::find_scene $corner]
    if {$scene eq "" || $scene eq "NULL"} {
        error "the flow defines no corner $corner"
    }
    foreach {check delay} {setup max hold min} {
        set slack [sta::time_sta_ui [sta::worst_slack_scene $scene $delay]]
        if {$slack > 1e6} {
            put [format "%-6s %-3s %10s" $check $corner untimed]
        } else {
            put [format "%-6s %-3s %10.2f ps" $check $corner $slack]
        }
    }
}

# A register that no stated clock reaches has no timed path of its own.
set registers [llength [all_registers]]
set clocked [expr {[llength [all_clocks]] ? [llength [all_registers -clock [all_clocks]]] : 0}]
put [format "%-10s %d" unclocked [expr {$registers - $clocked}]]

# A wire that misses a pin leaves that load out of its net's extraction, so the timer counts
# its driver as partly annotated. A driver with no parasitics at all is an output that drives
# nothing, or a net that is counted above as unrouted.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set annotation [sta::redirect_string_end]
puts $annotation
if {![regexp {Found (\d+) unannotated drivers} $annotation -> bare]
    || ![regexp {Found (\d+) partially unannotated drivers} $annotation -> partial]} {
    error "no driver counts in the annotation report"
}
put [format "%-10s %d" open $partial]

# PORT DELAYS
# Every port but a clock needs a minimum and a maximum delay on both edges. The constraints as
# applied are written out and replayed in a safe interpreter that keeps only the port delays.
set applied $::env(RESULTS_DIR)/6_check.sdc
write_sdc -no_timestamp $applied
set reader [interp create -safe]
$reader eval {
    proc unknown {args} {}
    proc get_ports {args} { return [lindex $args end] }
    proc record {direction arguments} {
        global seen
        set limits [lmap flag {-min -max} {
            if {$flag ni $arguments} continue
            string range $flag 1 end
        }]
        set edges [lmap flag {-rise -fall} {
            if {$flag ni $arguments} continue
            string range $flag 1 end
        }]
        if {$limits eq {}} {
            set limits {min max}
        }
        if {$edges eq {}} {
            set edges {rise fall}
        }
        foreach port [lindex $arguments end] {
            foreach limit $limits {
                foreach edge $edges {
                    set seen($direction,$port,$limit,$edge) 1
                }
            }
        }
    }
    proc set_input_delay {args} { record input $args }
    proc set_output_delay {args} { record output $args }
}
set in [open $applied]
$reader eval [read $in]
close $in

set undelayed {}
foreach {direction ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
    foreach port $ports {
        set name [get_full_name $port]
        foreach key {min,rise min,fall max,rise max,fall} {
            if {![$reader eval [list info exists seen($direction,$name,$key)]]} {
                lappend undelayed $name
                break
            }
        }
    }
}
interp delete $reader
foreach name [lrange $undelayed 0 9] {
    puts "no min and max delay: $name"
}
put [format "%-10s %d" undelayed [llength $undelayed]]

# SIZE
put [format "%-10s %d" instances [llength [$block getInsts]]]
set die [$block getDieArea]
put [format "%-10s %.1f x %.1f um" die [expr {[$die dx] / 1000.0}] [expr {[$die dy] / 1000.0}]]
close $report
