# Yosys elaboration check of one configuration (CONFIG = app or mgmt), or of ELAB_TOP.
# Reads the whole design with read_slang, elaborates it, and fails on any latch other than
# the clock gate's, any combinational loop, any undriven or multiply driven net.
set cfg $::env(CONFIG)
set top elm_core_$cfg
# Another top with a file list rtl/<top>.f (the split-lock tops: ELAB_TOP=elm_lockstep_<cfg>)
if {[info exists ::env(ELAB_TOP)]} { set top $::env(ELAB_TOP) }
# Output folder (the Makefile passes its BUILD folder)
set out build/elab
if {[info exists ::env(ELAB_DIR)]} { set out $::env(ELAB_DIR) }
set fh [open rtl/$top.f r]
set files {}
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} { lappend files $line }
}
close $fh
yosys read_slang -D SYNTHESIS --top $top {*}$files
yosys hierarchy -check -top $top
yosys proc
yosys flatten
yosys opt_clean
# The integrated clock gate (elm_clk_gate) holds the only intended latch (found by name, or
# by its source file where read_slang gives the latch an internal name).
yosys select -assert-none t:\$dlatch t:\$adlatch t:\$dlatchsr %u %u c:*clk_gate* %d \
  a:src=*elm_clk_gate.sv* %d
# Combinational loops and multiply driven nets.
yosys check -assert -noinit
# Undriven nets: read_slang drives a net that nothing drives with an all-X constant; find
# every net whose whole driver is such a constant in the elaborated netlist.
yosys write_verilog -noattr ${out}/${top}_elab.v
set fh [open ${out}/${top}_elab.v r]
set undriven {}
foreach line [split [read $fh] "\n"] {
  if {[regexp {^\s*assign\s+(\S+)\s*=\s*[0-9]+'h?x+;} $line -> net]} { lappend undriven $net }
}
close $fh
if {[llength $undriven] > 0} {
  error "undriven nets: [join [lrange $undriven 0 19] { }]"
}
yosys tee -o ${out}/${top}_stat.txt stat
puts "ELAB PASS $top"
