# OPTIONS
# Every option is a pair of words; lists are single words with blanks between the items.
array set opt {
    -top {} -out {} -sdc {} -libs {} -macro_dir {} -models {} -sources {} -include {}
    -library_dir {} -params {} -reset {} -dont_use {} -memory_max_bits 4096 -threads 1
    -stages {}
}
if {[llength $argv] % 2} {
    puts stderr "synth.tcl: options must come in pairs: $argv"
    exit 1
}
foreach {name value} $argv {
    if {![info exists opt($name)]} {
        puts stderr "synth.tcl: unknown option $name"
        exit 1
    }
    set opt($name) $value
}
foreach name {-top -out -sdc -libs -macro_dir -sources} {
    if {$opt($name) eq {}} {
        puts stderr "synth.tcl: $name is required"
        exit 1
    }
}

proc fail {text} {
    puts stderr "ERROR: synth.tcl: $text"
    exit 1
}

proc write_text {path text} {
    set channel [open $path w]
    puts -nonewline $channel $text
    close $channel
}

proc read_text {path} {
    set channel [open $path r]
    set text [read $channel]
    close $channel
    return $text
}

set out $opt(-out)
file mkdir $out

# LIBRARIES
# The standard cells go first because the first library sets the time unit (ps); the fakeram
# libraries are in ns.
foreach lib [concat $opt(-libs) [list $opt(-sdc)] $opt(-sources)] {
    if {![file exists $lib]} {
        fail "missing input $lib"
    }
}
read_liberty $opt(-libs)
if {$opt(-dont_use) ne {}} {
    set_dont_use -quiet $opt(-dont_use)
}

# A model without its Liberty file is kept as a black box, so that it is never built as
# registers; the run fails below if the netlist still instantiates it.
set macro_libs {}
set missing_libs {}
set macro_names {}
foreach model $opt(-models) {
    set name [file rootname [file tail $model]]
    lappend macro_names $name
    set lib [file join $opt(-macro_dir) $name.lib]
    if {[file exists $lib]} {
        lappend macro_libs $lib
    } else {
        lappend missing_libs $name $lib
    }
}
if {[llength $macro_libs]} {
    read_liberty $macro_libs
}

# DESIGN
set read_options [list -top $opt(-top) -language 1364-2005]
foreach folder $opt(-include) {
    lappend read_options -include $folder
}
foreach folder $opt(-library_dir) {
    lappend read_options -library_dir $folder
}
foreach parameter $opt(-params) {
    lappend read_options -parameter $parameter
}
foreach {name lib} $missing_libs {
    lappend read_options -blackbox $name
}
read_rtl {*}$read_options {*}$opt(-models) {*}$opt(-sources)

if {$opt(-reset) ne {}} {
    set_reset_inputs $opt(-reset)
}
set_memory_limit $opt(-memory_max_bits)
set_design_rules -same_polarity
set_thread_count $opt(-threads)

# SYNTHESIS
read_sdc $opt(-sdc)
if {[llength [get_clocks]] != 1} {
    fail "$opt(-sdc) must define exactly one clock, found [llength [get_clocks]]"
}
# The inner stages guide the equivalence checker and leave the netlist as it is. Files of an
# older run are removed first, because the checker would read them as hints too.
if {$opt(-stages) ne {}} {
    set stages [file normalize $opt(-stages)]
    if {[string first $stages/ [file normalize $out]/] == 0} {
        fail "the stages need a folder of their own, outside $out"
    }
    file delete -force $stages
    synthesize -stages $stages
} else {
    synthesize
}

# REPORTS
report_results > $out/results.rpt
report_checks -path_count 1 > $out/timing.rpt
report_checks -path_count 20 -format end > $out/endpoints.rpt
report_checks -path_count 1000000 -slack_max 0 -format end > $out/failing.rpt
# Paths from the unit's inputs, which carry the port delay of the constraints
report_checks -from [all_inputs] -path_count 40 -format end > $out/inputs.rpt
report_estimate > $out/estimate.rpt
report_cell_usage -flat > $out/cells.rpt
report_memories > $out/memories.rpt

# MACROS
# Cell usage rows are count, area and cell name.
array set macro_count {}
set macro_area 0.0
foreach line [split [read_text $out/cells.rpt] "\n"] {
    if {[regexp {^\s*(\d+)\s+([0-9.]+)\s+(\S+)\s*$} $line -> count area cell]
            && [lsearch -exact $macro_names $cell] >= 0} {
        set macro_count($cell) $count
        set macro_area [expr {$macro_area + $area}]
    }
}
foreach {name lib} $missing_libs {
    if {[info exists macro_count($name)]} {
        fail "the netlist holds $macro_count($name) of $name, whose Liberty file $lib is missing"
    }
}
set macro_total 0
set macro_list {}
foreach cell [lsort [array names macro_count]] {
    incr macro_total $macro_count($cell)
    lappend macro_list "$macro_count($cell) x $cell"
}

# RESULTS
array set result {}
foreach line [split [read_text $out/results.rpt] "\n"] {
    if {[regexp {^(cells|registers|area|worst slack|total negative slack) (\S+)$} $line -> key value]} {
        set result([string map {{ } _} $key]) $value
    }
}
foreach key {cells registers area worst_slack} {
    if {![info exists result($key)] || ![string is double -strict $result($key)]} {
        fail "no figure for [string map {_ { }} $key] in $out/results.rpt"
    }
}

# NETLIST PATH
# A cell line reads: delay, time, edge, fan-out, load, slew, pin -> pin (cell) net. The arc of
# the launching register is left out of the depth, and a full adder shows once per output.
set start {}
set end {}
set path_cells {}
foreach line [split [read_text $out/timing.rpt] "\n"] {
    if {[regexp {^Endpoint (\S+), slack} $line -> pin]} {
        set end $pin
    } elseif {[regexp {^Startpoint (\S+),} $line -> pin]} {
        set start $pin
    } elseif {[regexp {\s(\S+)/(\S+) -> \S+ \(\S+\) \S+$} $line -> instance pin]} {
        if {![regexp {^(CLK|CK|clk)$} $pin]} {
            lappend path_cells $instance
        }
    }
}
if {$start eq {} || $end eq {}} {
    fail "no worst path in $out/timing.rpt"
}
set netlist_path [list $start $end [llength [lsort -unique $path_cells]]]

# ESTIMATED PATH
# The estimate gives the latest path of each kind as "Path from A to B: .., slack S" and a row
# per cell, the first row being the start register or the port driver.
set estimate_slack {}
set estimate_path {}
set rows {}
set current {}
foreach line [split "[read_text $out/estimate.rpt]\n" "\n"] {
    if {[regexp {^Path from (\S+) to (\S+): .*slack (\S+)$} $line -> from to slack]} {
        set current [list $from $to $slack]
        set rows {}
    } elseif {$current ne {} && [regexp {^\s+[0-9.]+\s+[0-9.]+\s+[0-9.]+\s+\d+\s+\S+ \(.*\)$} $line]} {
        lappend rows $line
    } elseif {$current ne {} && [string trim $line] eq {}} {
        lassign $current from to slack
        if {![string is double -strict $slack] || ![llength $rows]} {
            fail "unreadable path from $from to $to in $out/estimate.rpt"
        }
        if {$estimate_slack eq {} || $slack < $estimate_slack} {
            set estimate_slack $slack
            set estimate_path [list $from $to [expr {[llength $rows] - 1}]]
        }
        set current {}
    }
}
if {$estimate_slack eq {}} {
    fail "no estimated path in $out/estimate.rpt"
}

# MEMORIES
# Lines read: module name: DEPTH x WIDTH = BITS bits, ports.
set largest_memory {}
set largest_bits 0
foreach line [split [read_text $out/memories.rpt] "\n"] {
    if {[string match {#*} $line] || [string trim $line] eq {}} {
        continue
    }
    if {![regexp {^\S+ (\S+): \d+ x \d+ = (\d+) bits} $line -> name bits]} {
        fail "unreadable line in $out/memories.rpt: $line"
    }
    if {$bits > $largest_bits} {
        set largest_bits $bits
        set largest_memory $name
    }
}

# FAILING ENDPOINTS
# Rows read: Endpoint PIN, slack S, from PIN. An endpoint counts for the instance that its name
# begins with, and a register or port of the top itself for the top.
array set fail_count {}
array set fail_worst {}
array set fail_start {}
set fail_total 0
foreach line [split [read_text $out/failing.rpt] "\n"] {
    if {![regexp {^Endpoint (\S+), slack (\S+), from (\S+)} $line -> pin slack from]
            || ![string is double -strict $slack] || $slack >= 0} {
        continue
    }
    set unit [lindex [split $pin .] 0]
    if {$unit eq $pin || [string first / $unit] >= 0} {
        set unit $opt(-top)
    }
    incr fail_total
    if {![info exists fail_count($unit)]} {
        set fail_count($unit) 0
        set fail_worst($unit) $slack
        set fail_start($unit) [list $from $pin]
    }
    incr fail_count($unit)
    if {$slack < $fail_worst($unit)} {
        set fail_worst($unit) $slack
        set fail_start($unit) [list $from $pin]
    }
}

# SUMMARY
proc verdict {slack} {
    return [expr {$slack < 0 ? "VIOLATED" : "met"}]
}

proc path_lines {path} {
    lassign $path from to depth
    return [format "%-22s %s\n%-22s %s\n%-22s %d cells\n" \
        "  start" $from "  end" $to "  logic depth" $depth]
}

set clock [lindex [get_clocks] 0]
set period [get_property $clock period]
set summary ""
append summary [format "%-22s %s\n" design [string trim "$opt(-top) [join $opt(-params) { }]"]]
append summary [format "%-22s %s ps (%.0f MHz)\n" "clock [get_name $clock]" $period \
    [expr {1e6 / $period}]]
append summary [format "%-22s %s\n" cells $result(cells)]
append summary [format "%-22s %s\n" registers $result(registers)]
append summary [format "%-22s %s\n" macros \
    [expr {$macro_total ? "$macro_total ([join $macro_list {, }])" : 0}]]
append summary [format "%-22s %s um2 (macros %.1f um2)\n" area $result(area) $macro_area]
append summary [format "%-22s %s ps (%s)\n" "worst slack" $estimate_slack [verdict $estimate_slack]]
append summary [path_lines $estimate_path]
append summary [format "%-22s %s ps (%s before buffering)\n" "netlist slack" \
    $result(worst_slack) [verdict $result(worst_slack)]]
append summary [path_lines $netlist_path]
if {[info exists result(total_negative_slack)]} {
    append summary [format "%-22s %s ps\n" "netlist TNS" $result(total_negative_slack)]
}
append summary [format "%-22s %d\n" "failing endpoints" $fail_total]
set fail_units {}
foreach unit [array names fail_count] {
    lappend fail_units [list $fail_worst($unit) $unit]
}
foreach pair [lsort -real -index 0 $fail_units] {
    set unit [lindex $pair 1]
    lassign $fail_start($unit) from pin
    append summary [format "%-22s %d, worst %s ps, %s to %s\n" "  $unit" $fail_count($unit) \
        $fail_worst($unit) $from $pin]
}
if {$largest_bits} {
    append summary [format "%-22s %s bits (%s), limit %s\n" "largest memory" $largest_bits \
        $largest_memory $opt(-memory_max_bits)]
} else {
    append summary [format "%-22s none, limit %s\n" "largest memory" $opt(-memory_max_bits)]
}
write_text $out/report.txt $summary
write_netlist $out/$opt(-top).v
