# ============================================================================
# macro_orient.tcl : register-file macros back to R0 after macro placement
# ============================================================================

# A mirrored register-file macro left the router with spacing faults on M4
# between the routes to its pins and the macro's own power shapes, so each
# one is put back to R0 near where the macro placer left it. The new place
# is snapped to the track grid, because a turned macro kept at its exact
# place can leave its pins off their tracks with no access point.
set block [ord::get_db_block]
set micron [$block getDbUnitsPerMicron]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock] || ![string match fakeregfile_* [$master getName]]} {
    continue
  }
  if {[$inst getOrient] eq "R0"} {
    continue
  }
  set status [$inst getPlacementStatus]
  set box [$inst getBBox]
  set location [list [expr {double([$box xMin]) / $micron}] [expr {double([$box yMin]) / $micron}]]
  $inst setPlacementStatus PLACED
  place_macro -macro_name [$inst getName] -location $location -orientation R0
  $inst setPlacementStatus $status
}
