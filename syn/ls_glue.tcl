# Canonicalize step of the synthesis of a split-lock top with its cores as black boxes
# (syn/syn.mk synth-lockstep): the flow's SYNTH_CANONICALIZE_TCL, run by Yosys after the whole
# top is elaborated (read_slang, --keep-hierarchy). The module of the two elm_core instances
# (one module, or one per instance) becomes one black box named elm_core, so that synthesis
# maps only the top: the delay lines, compare trees, record, reference-domain part, reset and
# mode logic. The box's ports (packed struct ports are vectors of the same name and width) are
# written to $RESULTS_DIR/stitch_unit_ports.v, from which syn/stitch_ports.py --stub writes the
# register stub that stands for each core at static timing.
# Environment: DESIGN_NAME (the top). Fails unless the top holds exactly two core instances.

set top $::env(DESIGN_NAME)
set core elm_core

# Module names of the design (read_slang names a module <module>$<path of its first instance>).
set found {}
foreach line [split [yosys tee -q -s result.string ls] "\n"] {
  if {[regexp {^\s+(\S+)\s*$} $line -> name] && [string first "${core}\$" $name] == 0} {
    lappend found $name
  }
}
if {[llength $found] < 1 || [llength $found] > 2} {
  error "ls_glue: [llength $found] modules of $core in $top (one or two expected)"
}
foreach name $found {
  puts "ls_glue: black box $core for $name"
  yosys blackbox $name
}
set first [lindex $found 0]
yosys rename $first $core
yosys chtype -map $first $core
foreach name [lrange $found 1 end] {
  yosys chtype -map $name $core
}
# Drop the modules below the cores, now unused.
yosys hierarchy -check -top $top
# two instances of the box in the design (the top holds the lockstep module, which holds both)
yosys select -assert-count 2 t:$core
yosys select =$core
yosys write_verilog -noattr -blackboxes -selected $::env(RESULTS_DIR)/stitch_unit_ports.v
yosys select -clear
