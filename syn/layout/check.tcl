source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# The stated constraints are read again over the flow's copy, behind the clock tree.
read_sdc $::env(SDC_FILE)
set_propagated_clock [all_clocks]
read_spef $::env(RESULTS_DIR)/6_final.spef

set report [open $::env(LAYOUT_CHECK_REPORT) w]
proc put {line} {
    global report
    puts $report $line
    puts $line
}

# TIMING
foreach corner {WC BC} {
    foreach {check delay} {setup max hold min} {
        set slack [sta::time_sta_ui [sta::worst_slack_scene [sta::find_scene $corner] $delay]]
        put [format "%-6s %-3s %10.2f ps" $check $corner $slack]
    }
}

# ROUTING
# A signal net with more than one pin and no wire is unrouted.
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins > 1 && [$net getWire] eq "NULL"} {
        incr unrouted
        if {$unrouted <= 10} {
            puts "unrouted: [$net getName]"
        }
    }
}
put [format "%-10s %d" unrouted $unrouted]

# The router's own report lists one violation in each block that starts with its type.
set drc 0
set drc_file $::env(REPORTS_DIR)/5_route_drc.rpt
if {![file exists $drc_file]} {
    put "drc        missing $drc_file"
} else {
    set in [open $drc_file]
    while {[gets $in line] >= 0} {
        if {[string match "violation type:*" [string trim $line]]} {
            incr drc
        }
    }
    close $in
    put [format "%-10s %d" drc $drc]
}

set cells [llength [$block getInsts]]
put [format "%-10s %d" instances $cells]
set die [$block getDieArea]
put [format "%-10s %.1f x %.1f um" die [expr {[$die dx] / 1000.0}] [expr {[$die dy] / 1000.0}]]
close $report
