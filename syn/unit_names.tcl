# Plain names for the units below a top, for stitching
#
# Slang names a unit by its instance path (ashl_feat$ashl_feat_syn.u_feat), so
# we rename each unit of SYN_UNITS to its source name. A unit run keeps the unit
# as a module of its own, and the stitched top makes it a black box, so both
# netlists carry the same module and port names.
foreach unit [env_var_or_empty SYN_UNITS] {
  set modules [tee -q -s result.string select -list-mod "$unit\$*"]
  if {[llength $modules] != 1} {
    error "unit_names: expected one module for $unit, found [llength $modules]: $modules"
  }
  set module [lindex $modules 0]
  yosys rename $module $unit
  yosys chtype -map $module $unit
  if {[env_var_equals SYN_UNIT_MODE blackbox]} {
    blackbox $unit
  } else {
    setattr -mod -set keep_hierarchy 1 $unit
  }
}
