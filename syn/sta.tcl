# ============================================================================
# sta.tcl
# Pre-placement timing of a synthesized block
# ============================================================================

set work     $::env(SYN_WORK)
set platform $::env(FLOW_HOME)/platforms/asap7
set top      [expr {[info exists ::env(TOP)] ? $::env(TOP) : "tnx_top"}]
set netlist  $work/results/asap7/$top/base/1_2_yosys.v

set libs {
    asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
    asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
    asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
    asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
    fakeram7_2048x39.lib
    fakeram7_64x256.lib
}
foreach lib $libs {
    read_liberty $platform/lib/NLDM/$lib
}
read_verilog $netlist
link_design $top
read_sdc [file dirname [info script]]/constraint.sdc

# Resets are unbuffered before placement, so only data pins are timed here
set_false_path -from [get_ports rst_n]

report_checks -path_delay max -group_path_count 5 -fields {slew cap} -digits 1
report_wns
report_tns

# Worst setup slack per unit, by endpoint. The netlist keeps the unit
# hierarchy, so the unit is the first level of the endpoint's name.
set worst [dict create]
foreach path [find_timing_paths -path_delay max -group_path_count 200000 -endpoint_path_count 1] {
    set pin   [get_full_name [get_property $path endpoint]]
    set unit  [lindex [split $pin /.] 0]
    if {[string first / $pin] < 0 && [string first . $pin] < 0} {
        set unit ports
    }
    set slack [get_property $path slack]
    if {![dict exists $worst $unit] || $slack < [dict get $worst $unit]} {
        dict set worst $unit $slack
    }
}
foreach unit [lsort [dict keys $worst]] {
    puts [format "unit %-10s worst slack %8.1f ps" $unit [dict get $worst $unit]]
}

# Any negative setup slack fails the run
set worst_all [tcl::mathfunc::min {*}[dict values $worst]]
if {$worst_all < 0.0} {
    puts [format "negative setup slack %.1f ps" $worst_all]
    exit 1
}
