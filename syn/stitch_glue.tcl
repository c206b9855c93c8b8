# Canonicalize step of the glue synthesis of a core top (syn/syn.mk stitch-core): the flow's
# SYNTH_CANONICALIZE_TCL, run by Yosys after the whole core is elaborated (read_slang,
# --keep-hierarchy). Every unit instance of elm_core becomes a black box named after its unit
# (elm_lsu, elm_dcache, ...), so that synthesis maps only the interconnect of elm_core and
# its reset, interrupt and clock-gate cells; the unit netlists of synth-units fill the boxes
# at static timing. The ports of each box are those of the unit as instantiated in the core
# (packed struct ports are vectors of the same name and width); they are written to
# $RESULTS_DIR/stitch_unit_ports.v for the port check against the unit netlists.
# Environment: ELM_STITCH_UNITS (unit module names), DESIGN_NAME (the core top).
# Fails when a unit has no instance or more than one directly under the core.

set top $::env(DESIGN_NAME)
set units $::env(ELM_STITCH_UNITS)

# Module names of the design (read_slang names a module of the hierarchy
# <module>$<path of its first instance>).
set modules {}
foreach line [split [yosys tee -q -s result.string ls] "\n"] {
  if {[regexp {^\s+(\S+)\s*$} $line -> name]} {
    lappend modules $name
  }
}

foreach unit $units {
  # The unit's instance sits directly under elm_core: <top>.<core instance>.<unit instance>
  set found {}
  foreach name $modules {
    set prefix "${unit}\$"
    if {[string first $prefix $name] != 0} {
      continue
    }
    set path [split [string range $name [string length $prefix] end] "."]
    if {[llength $path] == 3 && [lindex $path 0] eq $top} {
      lappend found $name
    }
  }
  if {[llength $found] != 1} {
    error "stitch: unit $unit has [llength $found] instances under the core top $top"
  }
  set name [lindex $found 0]
  puts "stitch: black box $unit for $name"
  yosys blackbox $name
  yosys rename $name $unit
  # (rename leaves the type of the instance; it follows the module here)
  yosys chtype -map $name $unit
}

# Drop the modules below the units, now unused; every cell must name a module of the design.
yosys hierarchy -check -top $top
# (a selection holds a black box only when named with "=")
yosys select {*}[lmap unit $units {string cat "=" $unit}]
yosys write_verilog -noattr -blackboxes -selected $::env(RESULTS_DIR)/stitch_unit_ports.v
yosys select -clear
