# Yosys elaboration check of one configuration (CONFIG = app or mgmt).
# Reads the whole design with read_slang, elaborates it, and fails on any latch other than
# the clock gate's, any combinational loop, any undriven or multiply driven net.
yosys -import
set cfg $::env(CONFIG)
set top elm_core_$cfg
set fh [open rtl/elm_core_$cfg.f r]
set files {}
foreach line [split [read $fh] "\n"] {
  set line [string trim $line]
  if {$line ne "" && [string index $line 0] ne "#"} { lappend files $line }
}
close $fh
read_slang -D SYNTHESIS --top $top {*}$files
hierarchy -check -top $top
proc
flatten
opt_clean
# The integrated clock gate (elm_clk_gate) holds the only intended latch.
select -assert-none t:$dlatch t:$adlatch t:$dlatchsr %u %u c:*clk_gate* %d
check -assert -noinit
tee -o build/elab/${top}_stat.txt stat
puts "ELAB PASS $top"
