# Floorplan repair of a unit run

# Leave recovery and removal out of the repair
# Before placement rst_ni drives every clear and preset pin on one unbuffered net, whose
# recovery no resizing can mend, and the repair would stop on it before any data path.
set ::sta_recovery_removal_checks_enabled 0
