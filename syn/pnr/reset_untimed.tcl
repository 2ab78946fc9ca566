# The reset net has no buffer tree until placement. Its paths are cut here so
# that the floorplan's repair works on the data paths only.
set_false_path -from [get_ports rst_ni]
