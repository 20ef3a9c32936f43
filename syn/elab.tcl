# Structural checks after elaboration
yosys hierarchy -check -top lgm_top
yosys proc
yosys flatten
yosys opt_clean

# Refuse latches
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr t:\$sr

# Refuse loops and multiply driven nets
yosys check -assert

# Refuse undriven nets, which the slang frontend ties to x at module level
set netlist /tmp/lgm_elab_[pid].il
yosys opt_expr -mux_undef
yosys write_rtlil $netlist
set handle [open $netlist r]
set undriven 0
while {[gets $handle line] >= 0} {
  if {[regexp {^  connect (\S+) .*'[01]*x} $line -> net]} {
    if {$undriven < 20} { puts "elab: undriven $net" }
    incr undriven
  }
}
close $handle
file delete $netlist
if {$undriven > 0} { error "elab: $undriven undriven nets" }
puts "elab: clean"
