# Static timing of a split-lock top (elm_lockstep_<cfg>) with both cores as register stubs,
# slow corner (syn/syn.mk synth-lockstep).
# Environment: ELM_STA_LIBS (Liberty files of the slow corner), ELM_LS_NETLISTS (the register
# stub of elm_core, syn/stitch_ports.py --stub, and the netlist of the top with the cores as
# black boxes), ELM_STA_TOP, ELM_STA_SDC, ELM_STA_OUT (report directory), ELM_STA_TAG (report
# name prefix); with ELM_LS_LEFS (technology, cell and macro LEFs) run by OpenROAD, linked
# flat and timed after repair_design (as syn/sta_synth.tcl does for one unit).
# A stub has a flip-flop on every port bit of the core, clocked by clk_i: every path from a
# core output (through the delay lines, the compare trees, the record and the crossing into
# the reference domain) starts at a stub flip-flop, every path into a core ends at one. The
# core's reference-domain outputs (fault levels) are flops of clk_ref_i in the core: their
# wire to the sampling flop of elm_ls_ref is a crossing of the stub's clock and is bounded by
# the SDC's crossing delay, not by the reference period.
# No wire load, ideal clocks; recovery and removal (the release of the top's resets at its reset
# pins) are checked with the data pins and reported apart (as synthesized, a reset net is
# unbuffered, so its recovery figure there is that net's slew). Reports in ELM_STA_OUT:
# <tag>_summary.rpt (WNS, TNS, failing end points, WNS of the paths from the cores' outputs,
# into the cores, to the record port, to the fault and safe-state outputs, per clock, between
# the top's own core-domain registers, and of recovery and removal at the reset pins),
# <tag>_paths.rpt (the worst paths of each of those in full), <tag>_drv.rpt.

set sta_recovery_removal_checks_enabled 1

set repaired [expr {[info exists ::env(ELM_LS_LEFS)] && $::env(ELM_LS_LEFS) ne ""}]
if {$repaired} {
  foreach lef $::env(ELM_LS_LEFS) {
    read_lef $lef
  }
}
foreach lib $::env(ELM_STA_LIBS) {
  read_liberty $lib
}
foreach file $::env(ELM_LS_NETLISTS) {
  if {![file exists $file]} {
    error "sta_lockstep: netlist missing: $file"
  }
  read_verilog $file
}
link_design $::env(ELM_STA_TOP)
read_sdc $::env(ELM_STA_SDC)
if {$repaired} {
  repair_design
}

set out $::env(ELM_STA_OUT)
set tag $::env(ELM_STA_TAG)

# The stub flip-flops of the two cores (syn/stitch_ports.py names them stub_<n>; the design
# has no other cell of that name). OpenSTA keeps the core instances as hierarchy, OpenROAD links
# flat: the leaf name is matched in both.
set core_flops {}
set core_insts {}
foreach cell [get_cells -hierarchical -quiet {*stub_*}] {
  set name [get_full_name $cell]
  if {[regexp {^(.*)[/.]stub_[0-9]+$} $name -> inst]} {
    lappend core_flops $cell
    if {[lsearch -exact $core_insts $inst] < 0} {
      lappend core_insts $inst
    }
  }
}
if {[llength $core_insts] != 2} {
  error "sta_lockstep: stub flip-flops in [llength $core_insts] core instances (two expected)"
}
set status_ports [get_ports -quiet {ls_status_o*}]
set fatal_ports [get_ports -quiet {fault_fatal_a_o safe_state_req_a_o fault_corrected_a_o}]

# Worst setup slack of the paths selected by args, over every path group (empty when there
# is none).
proc worst {args} {
  set w ""
  foreach path_end [find_timing_paths -path_delay max -group_path_count 1 \
      -endpoint_path_count 1 {*}$args] {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$w eq "" || $slack < $w} {
      set w $slack
    }
  }
  if {$w ne ""} {
    set w [format %.1f $w]
  }
  return $w
}

set fh [open $out/${tag}_summary.rpt w]
puts $fh "top $::env(ELM_STA_TOP)"
puts $fh "clock_period_ps $clk_period"
puts $fh "core_stub_flops [llength $core_flops] in [join $core_insts {, }]"
puts $fh "wns_ps [format %.1f [sta::worst_slack -max]]"
puts $fh "tns_ps [format %.1f [sta::total_negative_slack -max]]"
set viol 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0.0] {
  incr viol
}
puts $fh "failing_endpoints $viol"
puts $fh "wns_from_cores_ps [worst -from $core_flops]"
puts $fh "wns_to_cores_ps [worst -to $core_flops]"
puts $fh "wns_to_status_ps [worst -to $status_ports]"
puts $fh "wns_to_fault_outputs_ps [worst -to $fatal_ports]"
puts $fh "wns_clk_core_ps [worst -to [get_clocks clk_core]]"
set core_regs [all_registers -clock clk_core]
set top_regs {}
foreach reg $core_regs {
  if {[lsearch -exact $core_flops $reg] < 0} {
    lappend top_regs $reg
  }
}
puts $fh "wns_reg2reg_core_ps [worst -from $top_regs -to $top_regs]"
puts $fh "wns_clk_ref_ps [worst -to [get_clocks clk_ref]]"
set reset_pins [all_registers -async_pins]
puts $fh "reset_pins [llength $reset_pins]"
puts $fh "wns_recovery_ps [worst -to $reset_pins]"
set removal ""
foreach path_end [find_timing_paths -path_delay min -group_path_count 1 -endpoint_path_count 1 \
    -to $reset_pins] {
  set slack [sta::time_sta_ui [$path_end slack]]
  if {$removal eq "" || $slack < $removal} {
    set removal $slack
  }
}
puts $fh "wns_removal_ps [expr {$removal eq "" ? "" : [format %.1f $removal]}]"
close $fh

set fields {fanout}
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -sort_by_slack -fields $fields -digits 1 > $out/${tag}_paths.rpt
foreach {what sel} [list "from the cores' outputs" [list -from $core_flops] \
    "into the cores" [list -to $core_flops] \
    "to the record port" [list -to $status_ports] \
    "between the top's core-domain registers" [list -from $top_regs -to $top_regs] \
    "to the fault and safe-state outputs" [list -to $fatal_ports] \
    "in the reference domain" [list -to [get_clocks clk_ref]]] {
  set fp [open $out/${tag}_paths.rpt a]
  puts $fp "\n==== worst paths $what"
  close $fp
  report_checks -path_delay max -group_path_count 3 -endpoint_path_count 1 \
      -unique_paths_to_endpoint -sort_by_slack -fields $fields -digits 1 {*}$sel \
      >> $out/${tag}_paths.rpt
}

report_check_types -max_slew -max_capacitance -max_fanout -violators > $out/${tag}_drv.rpt
puts "sta_lockstep: WNS [format %.1f [sta::worst_slack -max]] ps"
