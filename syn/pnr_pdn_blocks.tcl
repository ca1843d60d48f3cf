# ============================================================================
# pnr_pdn_blocks.tcl
# Power grid of a unit around its blocks
# ============================================================================

source $::env(SCRIPTS_DIR)/util.tcl

# Global connections
add_global_connection -net {VDD} -inst_pattern {.*} -pin_pattern {^VDD$} -power
add_global_connection -net {VSS} -inst_pattern {.*} -pin_pattern {^VSS$} -ground

set_voltage_domain -name {CORE} -power {VDD} -ground {VSS}

# Standard cell grid
define_pdn_grid -name {top} -voltage_domains {CORE} -pins {M6}
add_pdn_stripe -grid {top} -layer {M1} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_stripe -grid {top} -layer {M2} -width {0.018} -pitch {0.54} -offset {0} -followpins
add_pdn_ring -grid {top} -layers {M5 M6} -widths {0.504 0.544} -spacings {0.096} \
  -core_offset {0.504}

add_pdn_stripe -grid {top} -layer {M5} -width {0.12} -spacing {0.072} -pitch {2.16} \
  -offset {1.50} -extend_to_core_ring
add_pdn_stripe -grid {top} -layer {M6} -width {0.288} -spacing {0.096} -pitch {4.32} \
  -offset {1.504} -extend_to_core_ring

add_pdn_connect -grid {top} -layers {M1 M2}
add_pdn_connect -grid {top} -layers {M2 M5}
add_pdn_connect -grid {top} -layers {M5 M6}

# Blocks and SRAM macros
# The blocks have their power pins on M5, under the parent's M6 straps. The
# SRAM macros have theirs on M4, so they take the M5 straps that cross them,
# which the platform's block strategy leaves unconnected.
proc power_pin_layers {master} {
    set layers {}
    foreach mpin [[$master findMTerm VDD] getMPins] {
        foreach box [$mpin getGeometry] {
            lappend layers [[$box getTechLayer] getName]
        }
    }
    return [lsort -unique $layers]
}

set blocks {}
set rams {}
foreach inst [[ord::get_db_block] getInsts] {
    set master [$inst getMaster]
    if {![$master isBlock]} {
        continue
    }
    set layers [power_pin_layers $master]
    if {$layers eq {M5}} {
        lappend blocks [$master getName]
    } elseif {$layers eq {M4}} {
        lappend rams [$master getName]
    } else {
        utl::error PDN 9000 "[$master getName]: power pins on $layers, neither M4 nor M5 alone"
    }
}
set blocks [lsort -unique $blocks]
set rams [lsort -unique $rams]

set halo_x $::env(MACRO_ROWS_HALO_X)
set halo_y $::env(MACRO_ROWS_HALO_Y)
set halo "$halo_x $halo_y $halo_x $halo_y"

if {[llength $blocks] > 0} {
    define_pdn_grid -macro -cells $blocks -halo $halo -voltage_domains {CORE} -name {block_grid}
    add_pdn_connect -grid {block_grid} -layers {M5 M6}
}

if {[llength $rams] > 0} {
    define_pdn_grid -macro -cells $rams -halo $halo -voltage_domains {CORE} -name {ram_grid}
    add_pdn_connect -grid {ram_grid} -layers {M4 M5}
}
