# RESET PATHS
# Placement has buffered the reset tree by now, so its exception from the
# constraints is lifted and every later repair and report times it.
unset_path_exceptions -from [get_ports i_rst_n]
