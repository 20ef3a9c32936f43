# Module sharing by parameter set
# slang gives every instance a module of its own. Modules with the same source and
# parameters elaborate to the same body, so each group is replaced by one module and
# technology mapping sees every parameter set once. Bodies are compared as RTLIL text
# without source locations and automatic name indices.

# List the design modules below the top
proc lgm_modules {} {
  set modules {}
  foreach name [split [string trim [tee -q -s result.string select -list-mod *]] "\n"] {
    set name [string trim $name]
    if { $name ne "" && $name ne $::env(DESIGN_NAME) } {
      lappend modules $name
    }
  }
  return $modules
}

# Give every module a plain name, so selections need no escapes
set index 0
set origin [dict create]
set instances [dict create]
foreach module [lgm_modules] {
  set base [lindex [split $module "\$"] 0]
  set plain ${base}__[incr index]
  yosys rename $module $plain
  chtype -map $module $plain
  dict set origin $plain [lindex [split $module "\$"] 1]
  dict set instances $plain 1
}
puts "dedup: [llength [lgm_modules]] modules below $::env(DESIGN_NAME)"

# Merge equal bodies, leaves first, until no group is left
set merged 1
while { $merged > 0 } {
  set merged 0
  set first [dict create]
  foreach module [lgm_modules] {
    set body [tee -q -s result.string dump $module]
    regsub -all -line {^\s*(attribute \\src|module |autoidx).*$} $body "" body
    regsub -all {\$[0-9]+} $body "\$" body
    set key "[regsub {__[0-9]+$} $module ""]|$body"
    if { [dict exists $first $key] } {
      set kept [dict get $first $key]
      dict incr instances $kept [dict get $instances $module]
      chtype -map $module $kept
      delete $module
      incr merged
    } else {
      dict set first $key $module
    }
  }
  puts "dedup: merged $merged modules"
}

# Name each parameter set after its module, numbered where a module has several
set groups [dict create]
foreach module [lgm_modules] {
  dict lappend groups [regsub {__[0-9]+$} $module ""] $module
}
dict for {base members} $groups {
  set number 0
  foreach module $members {
    set name $base
    if { [llength $members] > 1 } {
      set name ${base}_p[incr number]
    }
    yosys rename $module $name
    chtype -map $module $name
    if { [lsearch -exact [env_var_or_empty LGM_KEEP_MODULES] $base] >= 0 } {
      setattr -mod -set keep_hierarchy 1 $name
    }
    puts "dedup: $name, [dict get $instances $module] instances, first [dict get $origin $module]"
  }
}
