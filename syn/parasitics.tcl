# Parasitics of a layout stage

# Read the extracted parasitics of a finished layout, and estimate them at an earlier stage, from
# the global route after it and from placement before it. Returns what was read.
proc abz_read_parasitics {stage} {
  set spef $::env(RESULTS_DIR)/6_final.spef
  if {$stage eq "6_final" && [file exists $spef]} {
    read_spef $spef
    return "spef"
  } elseif {[string match 5_* $stage]} {
    estimate_parasitics -global_routing
    return "global route estimate"
  }
  estimate_parasitics -placement
  return "placement estimate"
}
