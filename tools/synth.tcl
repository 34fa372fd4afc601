# settings come from syn/synth.mk through the environment

proc setting {name} {
    if {![info exists ::env($name)] || [string trim $::env($name)] eq ""} {
        puts stderr "synth: $name is not set"
        exit 3
    }
    return [string trim $::env($name)]
}

proc optional {name fallback} {
    if {[info exists ::env($name)] && [string trim $::env($name)] ne ""} {
        return [string trim $::env($name)]
    }
    return $fallback
}

proc fail {text} {
    puts stderr "synth: $text"
    exit 3
}

proc need_file {path} {
    if {![file readable $path]} {
        fail "cannot read $path"
    }
    return $path
}

# file lists, -F relative to the list
proc list_sources {list_file} {
    set sources {}
    set folder [file dirname $list_file]
    set handle [open [need_file $list_file] r]
    set words {}
    foreach line [split [read $handle] "\n"] {
        regsub {(//|#).*$} $line {} line
        lappend words {*}$line
    }
    close $handle
    for {set i 0} {$i < [llength $words]} {incr i} {
        set word [lindex $words $i]
        if {$word eq "-F" || $word eq "-f"} {
            incr i
            set nested [lindex $words $i]
            if {$word eq "-F"} {
                set nested [file join $folder $nested]
            }
            lappend sources {*}[list_sources $nested]
        } elseif {[string match -* $word] || [string match +* $word]} {
            fail "option $word in $list_file is not read"
        } else {
            lappend sources [need_file [file join $folder $word]]
        }
    }
    return $sources
}

proc read_text {path} {
    set handle [open [need_file $path] r]
    set text [read $handle]
    close $handle
    return $text
}

proc unit_of {name} {
    if {[llength [get_ports -quiet $name]] > 0} {
        return port
    }
    set cell [file dirname $name]
    set slash [string first / $cell]
    if {$slash > 0} {
        return [string range $cell 0 [expr {$slash - 1}]]
    }
    return top
}

set top [setting SYN_TOP]
set out [setting SYN_OUT]
set report_only [optional SYN_REPORT_ONLY 0]
file mkdir $out

# libraries, standard cells first so that their units hold
set libraries {}
foreach library [setting SYN_LIBS] {
    lappend libraries [need_file $library]
}
read_liberty {*}$libraries
set lefs {}
foreach lef [setting SYN_LEFS] {
    lappend lefs [need_file $lef]
}
read_lef {*}$lefs
set_dont_use [setting SYN_DONT_USE]
set_thread_count [optional SYN_THREADS 2]

read_rtl -top $top {*}[list_sources [setting SYN_FILELIST]]

# units stay modules, for area by unit and unit-level layout
set units [optional SYN_UNITS ""]
if {$units ne ""} {
    set_keep_hierarchy {*}$units
}

set_design_rules -same_polarity

# build for a share of the period, reports time the full period
set_layout_estimate -figures [list aim [setting SYN_PERIOD_SHARE]]
read_sdc [need_file [setting SYN_SDC]]

# instance to module, for the unit table
set instance_module {}
foreach cell [get_cells -quiet -filter {is_hierarchical == true} *] {
    dict set instance_module [get_full_name $cell] [get_property $cell ref_name]
}

synthesize -effort [optional SYN_EFFORT medium]

write_netlist $out/$top.v
report_results > $out/results.txt
report_cell_usage > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 100 > $out/paths.txt
report_checks -path_count 1000000 -format end > $out/endpoints.txt
report_checks -slack_max 0 -path_count 1000000 > $out/failing_paths.txt
report_check_types > $out/design_rules.txt
report_self_check > $out/self_check.txt

# totals
set totals {}
foreach line [split [read_text $out/results.txt] "\n"] {
    if {[regexp {^(cells|registers|area) ([0-9.]+)$} $line -> key value]} {
        dict set totals $key $value
    }
}
foreach key {cells registers area} {
    if {![dict exists $totals $key]} {
        fail "no $key in $out/results.txt"
    }
}

# the estimate times against the aimed share of the period, so its unused part is added back
set estimate_slack ""
set unused ""
foreach line [split [read_text $out/estimate.txt] "\n"] {
    if {[regexp {^Module \S+: period [0-9.]+, of which the aim leaves ([0-9.]+) unused$} $line -> value]} {
        if {$unused eq ""} {
            set unused $value
        }
    } elseif {[regexp {^Path from .* slack (-?[0-9.]+)$} $line -> value]} {
        if {$estimate_slack eq "" || $value < $estimate_slack} {
            set estimate_slack $value
        }
    }
}
if {$estimate_slack eq "" || $unused eq ""} {
    fail "no period or path in $out/estimate.txt"
}
set estimate_slack [expr {$estimate_slack + $unused}]

set netlist_slack [worst_slack -max]
set netlist_tns [total_negative_slack -max]
if {$netlist_slack >= 1e29} {
    fail "no timed path"
}

# area and cells by module
set module ""
set module_cells {}
set module_area {}
foreach line [split [read_text $out/cells.txt] "\n"] {
    if {[regexp {^=== (\S+) ===$} $line -> name]} {
        set module $name
    } elseif {$module ne "" && [regexp {^\s+([0-9]+)\s+([0-9.]+) cells$} $line -> count area]} {
        dict set module_cells $module $count
        dict set module_area $module $area
    }
}

# endpoints by unit
set unit_worst {}
set unit_failing {}
set failing {}
set ranked {}
set endpoint_count 0
foreach line [split [read_text $out/endpoints.txt] "\n"] {
    if {$line eq ""} {
        continue
    }
    if {![regexp {^Endpoint (\S+), slack (-?[0-9.]+), from (\S+)$} $line -> endpoint slack startpoint]} {
        fail "unread line in $out/endpoints.txt: $line"
    }
    incr endpoint_count
    set end_unit [unit_of $endpoint]
    if {![dict exists $unit_worst $end_unit] || $slack < [dict get $unit_worst $end_unit]} {
        dict set unit_worst $end_unit $slack
    }
    set row [list $slack [unit_of $startpoint] $startpoint $end_unit $endpoint]
    lappend ranked $row
    if {$slack < 0} {
        dict incr unit_failing $end_unit
        lappend failing $row
    }
}
if {$endpoint_count == 0} {
    fail "no endpoint in $out/endpoints.txt"
}

# macro clock-to-output from one instance of each kind
set macro_kinds {}
foreach macro [get_cells -hierarchical -filter {is_macro == true}] {
    dict lappend macro_kinds [get_property $macro ref_name] [get_full_name $macro]
}
set macro_rows {}
foreach kind [lsort [dict keys $macro_kinds]] {
    set instances [dict get $macro_kinds $kind]
    set worst ""
    set clock_to_output ""
    foreach instance $instances {
        report_checks -through [get_pins $instance/A_DOUT*] -path_count 1 > $out/macro_path.txt
        foreach line [split [read_text $out/macro_path.txt] "\n"] {
            if {[regexp {^Endpoint .*, slack (-?[0-9.]+)$} $line -> slack]} {
                if {$worst eq "" || $slack < $worst} {
                    set worst $slack
                }
            } elseif {[regexp {^\s+([0-9.]+)\s.*/A_CLK -> A_DOUT} $line -> delay]} {
                if {$clock_to_output eq "" || $delay > $clock_to_output} {
                    set clock_to_output $delay
                }
            }
        }
    }
    if {$worst eq "" || $clock_to_output eq ""} {
        fail "no timed path through $kind"
    }
    lappend macro_rows [list $kind [llength $instances] $clock_to_output $worst]
}
file delete $out/macro_path.txt

# summary
set summary [open $out/summary.txt w]
puts $summary "top $top"
puts $summary [format "period %.3f" [get_property [get_clocks clk] period]]
puts $summary "cells [dict get $totals cells]"
puts $summary "registers [dict get $totals registers]"
puts $summary "area [dict get $totals area]"
puts $summary [format "period_share %s" [setting SYN_PERIOD_SHARE]]
puts $summary [format "slack_estimate %.3f" $estimate_slack]
puts $summary [format "slack_netlist %.3f" $netlist_slack]
puts $summary [format "tns_netlist %.3f" $netlist_tns]
puts $summary "endpoints $endpoint_count"
puts $summary "failing_endpoints [llength $failing]"
puts $summary ""
puts $summary [format "%-14s %-16s %8s %12s %10s %8s" unit module cells area worst failing]
foreach unit [lsort [dict keys $unit_worst]] {
    set module -
    if {[dict exists $instance_module $unit]} {
        set module [dict get $instance_module $unit]
    } elseif {$unit eq "top"} {
        set module $top
    }
    set cells -
    set area -
    if {[dict exists $module_cells $module]} {
        set cells [dict get $module_cells $module]
        set area [dict get $module_area $module]
    }
    set count 0
    if {[dict exists $unit_failing $unit]} {
        set count [dict get $unit_failing $unit]
    }
    puts $summary [format "%-14s %-16s %8s %12s %10.3f %8d" $unit $module $cells $area [dict get $unit_worst $unit] $count]
}
puts $summary ""
puts $summary [format "%-36s %5s %8s %8s" macro count clk_to_q slack]
foreach row $macro_rows {
    puts $summary [format "%-36s %5d %8.3f %8.3f" {*}$row]
}
puts $summary ""
puts $summary "worst endpoints: slack, start unit, startpoint, end unit, endpoint"
foreach row [lrange [lsort -real -index 0 $ranked] 0 19] {
    puts $summary [join $row " "]
}
puts $summary ""
puts $summary "failing endpoints: slack, start unit, startpoint, end unit, endpoint"
foreach row [lsort -real -index 0 $failing] {
    puts $summary [join $row " "]
}
if {[llength $failing] == 0} {
    puts $summary none
}
close $summary

puts [read_text $out/summary.txt]

if {$estimate_slack < 0 || $netlist_slack < 0} {
    if {$report_only} {
        puts stderr "synth: negative setup slack, reported only"
    } else {
        puts stderr "synth: negative setup slack"
        exit 1
    }
}
