# ============================================================================
# keep_units.tcl : keep each unit as its own netlist module
# ============================================================================

# Elaboration names a module after its instance path (sal_mem_port$...), so
# each unit is matched by its name with any suffix.
foreach unit {
  sal_ingress sal_tracker_table sal_snoop_filter sal_snoop_engine
  sal_data_buffer sal_mem_port sal_mbd sal_regs
} {
  setattr -mod -set keep_hierarchy 1 $unit "$unit\$*"
}

# Parts kept inside a unit
if { [info exists ::env(SAL_KEEP_PARTS)] } {
  foreach part $::env(SAL_KEEP_PARTS) {
    setattr -mod -set keep_hierarchy 1 $part "$part\$*"
  }
}
