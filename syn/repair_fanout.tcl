# Fanout repair before floorplan timing
# ABC buffers each kept module alone, so a net that leaves the module, such as a stage
# enable that reaches every multiplier, is still driven by one cell. Buffer it here, as
# ABC does inside a flat unit.
set_max_fanout 32 [current_design]
repair_design_helper
