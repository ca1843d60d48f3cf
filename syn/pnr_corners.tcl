# ============================================================================
# pnr_corners.tcl
# Worst slack per corner and unrouted nets
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_corners.rpt w]

# Worst slack per corner
foreach corner $::env(CORNERS) {
    foreach {check delay} {setup max hold min} {
        set paths [find_timing_paths -path_delay $delay -scenes $corner \
                       -group_path_count 1 -sort_by_slack]
        if {[llength $paths] == 0} {
            puts $report [format "%-8s %-2s %-5s none" slack $corner $check]
            continue
        }
        set slack [get_property [lindex $paths 0] slack]
        puts $report [format "%-8s %-2s %-5s %.2f" slack $corner $check $slack]
    }
}

# Unrouted nets
# A signal net with two or more pins and no wire counts as unrouted.
set unrouted 0
set signal   0
foreach net [[ord::get_db_block] getNets] {
    if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
        continue
    }
    set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
    if {$pins < 2} {
        continue
    }
    incr signal
    if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
        incr unrouted
    }
}
puts $report [format "%-8s %d" nets $signal]
puts $report [format "%-8s %d" unrouted $unrouted]

close $report
