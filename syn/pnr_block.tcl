# ============================================================================
# pnr_block.tcl
# Parameters removed from the instances of a laid-out block
# ============================================================================

# A black-boxed block keeps the parameters of its source on its instance,
# which neither its timing model nor the netlist reader of the layout steps
# accept, so every parameter is removed from the instances of each block.
foreach block $::env(SYNTH_BLACKBOXES) {
    set dump $::env(OBJECTS_DIR)/block_$block.il
    tee -q -o $dump dump t:$block
    set names {}
    set file [open $dump r]
    foreach line [split [read $file] "\n"] {
        if {[regexp {^\s*parameter\s+(?:signed\s+|real\s+)?\\(\S+)} $line -> name]} {
            lappend names $name
        }
    }
    close $file
    foreach name [lsort -unique $names] {
        setparam -unset $name t:$block
    }
}
