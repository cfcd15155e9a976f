# =============================================================================
# floorplan_post.tcl : time the reset again after the floorplan
# =============================================================================

# The constraints cut rst_ni until the reset net is buffered. The cut is taken
# back here, before the floorplan's constraints are written for placement.
unset_path_exceptions -from [get_ports rst_ni]
