# ============================================================================
# breakdown.tcl
# Cells and area per unit and submodule
# ============================================================================
yosys -import

set platform $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
set lib_args {}
foreach lib [concat [lsort [glob $platform/asap7sc7p5t_*_RVT_SS_nldm_2*.lib*]] \
                 [list $platform/fakeram7_2048x39.lib $platform/fakeram7_64x256.lib]] {
    lappend lib_args -liberty $lib
    read_liberty -lib $lib
}

set top [expr {[info exists ::env(TOP)] ? $::env(TOP) : "tnx_top"}]

read_verilog $::env(NETLIST)
hierarchy -top $top
setattr -mod -unset keep_hierarchy *
flatten

# ----------------------------------------------------------------------------
# Groups: each unit, and each instance one level below a unit
# ----------------------------------------------------------------------------
set groups [dict create]
foreach cell [split [string trim [tee -q -s result.string select -list $top/c:*]] "\n"] {
    set name [string range $cell [expr {[string first / $cell] + 1}] end]
    set name [string trimleft $name \\]
    set path [split $name .]
    if {[llength $path] < 2} {
        continue
    }
    dict set groups [lindex $path 0] 1
    if {[llength $path] > 2} {
        dict set groups "[lindex $path 0].[lindex $path 1]" 1
    }
}

set report [open $::env(REPORT) w]
foreach group [lsort [dict keys $groups]] {
    set pattern [string map {[ \\[ ] \\]} $group]
    tee -q -o $::env(REPORT).tmp stat {*}$lib_args $top/c:$pattern.*
    set text [read [set handle [open $::env(REPORT).tmp]]]
    close $handle
    if {![regexp {(\d+)\s+\S+\s+cells\n} $text -> cells] ||
        ![regexp "Chip area for module '\\\\$top': (\[0-9.\]+)" $text -> area]} {
        error "no statistics for $group"
    }
    puts $report [format "%-40s %8d cells %12.1f um2" $group $cells $area]
}
close $report
file delete $::env(REPORT).tmp
