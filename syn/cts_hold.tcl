# Hold repair after the clock tree, in place of the flow's own.
# The flow caps repair at 20 % new buffers, which the minimum input delay
# exceeds on units such as mth_ingress whose inputs go straight into
# registers, so the cap is raised here. Setup and hold margins are the
# flow's settings from syn/config.mk.
repair_timing_helper -max_buffer_percent 100

detailed_placement
check_placement -verbose
