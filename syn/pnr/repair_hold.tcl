# ============================================================================
# repair_hold.tcl : second hold repair after the clock tree
# ============================================================================

# A unit with thousands of configuration inputs wired straight to flops needs
# more hold buffers than the first repair may insert, because each input is
# timed from the ideal clock edge against a leaf some 280 ps later.
estimate_parasitics -placement
repair_timing -hold -hold_margin 0 -max_buffer_percent 60
detailed_placement
check_placement
