# Glue of lgm_top

# Drop the parameters of the black-box units
# OpenSTA reads no parameter list on a cell instance, and the unit netlists carry their own.
set names {}
foreach line [split [tee -q -s result.string dump t:lgm_*] "\n"] {
  if { [regexp {^\s*parameter \\(\S+)} $line -> name] } {
    lappend names $name
  }
}
foreach name [lsort -unique $names] {
  setparam -unset $name t:lgm_*
}
puts "glue: [llength [lsort -unique $names]] parameters dropped from the units"
