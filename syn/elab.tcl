# Yosys elaboration check of one configuration (CONFIG = app or mgmt), or of ELAB_TOP.
# Reads the whole design with read_slang, elaborates it, and fails on any latch other than
# the clock gate's, any combinational loop, any undriven or multiply driven net, and any
# synchronizer whose input is not a single flop or a top-level input port.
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
# Clock crossings. The input (d_i) of every elm_sync chain must be the output of one flop or
# a top-level input port, reached through buffers only: a function of several flops that
# change at one edge can glitch, and a first stage that samples the glitch passes it on as a
# level. The toggle of elm_sync_pulse and the request and acknowledge of elm_sync_handshake
# cross through elm_sync chains of their own and are checked with them. On an elm_core top
# the reference-domain fault outputs and the safe-state request must be single flops too (a
# level that the integrator may synchronize). The check does not tell the flop's clock.
# A waiver names chains (a pattern on the instance path), the source file of the logic that
# drives them, and why that logic cannot glitch; it is printed on every run and holds only
# while the driving cell comes from that file.
set sync_waivers {
  {u_ls.u_sync_mode rtl/lockstep/elm_lockstep.sv
    "the mode strap XOR its register, which is static from the first edge after reset"}
  {u_ls.u_ref.u_sync_err rtl/lockstep/elm_ls_record.sv
    "OR of the two redundant lockstep error flops, set at one edge and set-only to reset"}
  {u_ls.u_core_b.u_sync_* rtl/lockstep/elm_lockstep.sv
    "core B's input select, static after reset: port set B's lines or delay-line flops"}
}
# Names of the objects of a selection (the module prefix removed).
proc sel_names {args} {
  set f [file join $::out ${::top}_sel.txt]
  yosys select -write $f {*}$args
  set fh [open $f r]
  set names {}
  foreach line [split [read $fh] "\n"] {
    set line [string trim $line]
    if {$line ne ""} { lappend names [string range $line [expr {[string first / $line] + 1}] end] }
  }
  close $fh
  return $names
}
set ff_cells {}
foreach n [sel_names t:*dff*] { dict set ff_cells $n 1 }
set buf_cells {}
foreach n [sel_names {t:$pos} {t:$buf} %u] { dict set buf_cells $n 1 }
set top_inputs {}
foreach n [sel_names i:*] { dict set top_inputs $n 1 }
# Follows a net back through wire aliases and buffers; returns "" when every driver is a flop
# or a top input port, otherwise the first other driver ("cell <name> <source>" or "undriven").
proc sync_source {net} {
  set todo [list $net]
  set seen {}
  while {[llength $todo] > 0} {
    set n [lindex $todo 0]
    set todo [lrange $todo 1 end]
    if {[dict exists $seen $n]} { continue }
    dict set seen $n 1
    if {[dict exists $::top_inputs $n]} { continue }
    set cells [sel_names w:$n %ci1 c:* %i]
    set wires [sel_names w:$n %ci1 w:* %i w:$n %d]
    if {[llength $cells] == 0 && [llength $wires] == 0} { return "undriven $n" }
    foreach c $cells {
      if {[dict exists $::ff_cells $c]} { continue }
      if {[dict exists $::buf_cells $c]} {
        lappend todo {*}[sel_names c:$c %ci1 c:$c %d]
        continue
      }
      set src ""
      catch {set src [rtlil::get_attr -string $::top $c src]}
      return "cell $c $src"
    }
    lappend todo {*}$wires
  }
  return ""
}
set chains {}
foreach w [sel_names a:async_reg w:* %i] {
  if {[regexp {^(.*)\.sync_q$} $w -> inst]} { lappend chains $inst }
}
set chain_ffs [llength [sel_names t:*dff* a:src=*elm_sync.sv* %i]]
if {[llength $chains] == 0 || [llength $chains] != $chain_ffs} {
  error "synchronizer check: [llength $chains] elm_sync chains found by name, $chain_ffs flops"
}
set sync_checks {}
foreach inst $chains { lappend sync_checks [list $inst $inst.d_i] }
if {![info exists ::env(ELAB_TOP)]} {
  foreach port {fault_corrected_o fault_uncorrected_o fault_fatal_o safe_state_req_o} {
    lappend sync_checks [list "port $port" $port]
  }
}
set sync_bad {}
set sync_waived 0
foreach chk $sync_checks {
  lassign $chk what net
  if {[llength [sel_names w:$net]] != 1} {
    lappend sync_bad "$what: no net $net"
    continue
  }
  set why [sync_source $net]
  if {$why eq ""} { continue }
  set waived 0
  foreach wv $sync_waivers {
    lassign $wv pat file reason
    if {[string match $pat $what] && [string match "cell * $file:*" $why]} {
      puts "ELAB WAIVED synchronizer input $what: $why: $reason"
      set waived 1
      incr sync_waived
      break
    }
  }
  if {!$waived} { lappend sync_bad "$what: $why" }
}
foreach b $sync_bad { puts "ELAB FAIL not driven by one flop or input port: $b" }
if {[llength $sync_bad] > 0} {
  error "[llength $sync_bad] synchronizer inputs or reference outputs not driven by one flop"
}
set sync_summary "synchronizer inputs: [llength $chains] elm_sync chains and\
  [expr {[llength $sync_checks] - [llength $chains]}] reference outputs, $sync_waived waived"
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
puts "ELAB PASS $top ($sync_summary)"
