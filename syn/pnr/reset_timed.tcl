# Placement builds the reset tree, so the reset is timed again from here on.
unset_path_exceptions -from [get_ports rst_ni]
