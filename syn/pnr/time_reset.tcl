# ============================================================================
# time_reset.tcl : time the reset input after global placement
# ============================================================================

# Each placement step reloads the floorplan SDC with its false path on
# rst_n, so the path is cleared again here. The clock tree step writes the
# SDC that every later step reads.
unset_path_exceptions -from [get_ports rst_n]
