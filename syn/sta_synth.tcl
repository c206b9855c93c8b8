# Post-synthesis static timing analysis of one top at the slow corner.
# Environment: ELM_STA_LIBS (Liberty files of the slow corner, macros included),
# ELM_STA_NETLIST (the synthesized netlist), ELM_STA_TOP, ELM_STA_SDC, ELM_STA_OUT (report
# directory), ELM_STA_TAG (report name prefix).
# Run by OpenSTA (sta): the netlist as synthesized. Run by OpenROAD with ELM_STA_ODB (the
# flow's 1_synth.odb): the netlist after repair_design, which buffers the high-fanout nets
# that synthesis leaves with slews of several ns; this is the closer estimate of logic depth.
# No wire load and ideal clocks in both: a logic-depth check before placement.
# The reset is not buffered before placement, so recovery and removal checks are left out:
# only data pins of registers, macros and outputs are timed.

set sta_recovery_removal_checks_enabled 0

foreach lib $::env(ELM_STA_LIBS) {
  read_liberty $lib
}
set repaired [expr {[info exists ::env(ELM_STA_ODB)] && $::env(ELM_STA_ODB) ne ""}]
if {$repaired} {
  read_db $::env(ELM_STA_ODB)
} else {
  read_verilog $::env(ELM_STA_NETLIST)
  link_design $::env(ELM_STA_TOP)
}
read_sdc $::env(ELM_STA_SDC)
if {$repaired} {
  repair_design
}

set out $::env(ELM_STA_OUT)
set tag $::env(ELM_STA_TAG)

# Path groups by kind. Register to register paths are the design's own; paths from or to
# ports depend on the io delays (a fifth of the period on each side of a unit).
set regs [all_registers]
set ins [all_inputs -no_clocks]
set outs [all_outputs]
# (a group only where both ends exist: a combinational layout block has no registers)
set groups {}
foreach {name from to} [list reg2reg $regs $regs in2reg $ins $regs reg2out $regs $outs \
    in2out $ins $outs] {
  if {[llength $from] > 0 && [llength $to] > 0} {
    group_path -name $name -from $from -to $to
    lappend groups $name
  }
}
lappend groups clk_core

# Five worst setup paths, one per end point, all path groups together.
report_checks -path_delay max -group_path_count 5 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -digits 1 \
    > $out/${tag}_paths.rpt

# The five worst register to register paths, one per end point.
if {[lsearch -exact $groups reg2reg] >= 0} {
  report_checks -path_delay max -path_group reg2reg -group_path_count 5 -endpoint_path_count 1 \
      -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -digits 1 \
      > $out/${tag}_reg2reg.rpt
} else {
  set fh [open $out/${tag}_reg2reg.rpt w]
  puts $fh "no register to register path: the top has no registers"
  close $fh
}

# The worst path of each path group (macro pins and reference-clock paths stay in the clock
# groups).
report_checks -path_delay max -digits 1 > $out/${tag}_groups.rpt

set fh [open $out/${tag}_summary.rpt w]
puts $fh "top $::env(ELM_STA_TOP)"
puts $fh "clock_period_ps $clk_period"
puts $fh "wns_ps [format %.1f [sta::worst_slack -max]]"
puts $fh "tns_ps [format %.1f [sta::total_negative_slack -max]]"
set viol 0
foreach path_end [find_timing_paths -path_delay max -group_path_count 100000 \
    -endpoint_path_count 1 -slack_max 0.0] {
  incr viol
}
puts $fh "failing_endpoints $viol"
foreach group $groups {
  set worst ""
  foreach path_end [find_timing_paths -path_delay max -path_group $group \
      -group_path_count 1 -endpoint_path_count 1] {
    set worst [format %.1f [sta::time_sta_ui [$path_end slack]]]
  }
  if {$worst ne ""} {
    puts $fh "wns_${group}_ps $worst"
  }
}
close $fh

report_check_types -max_slew -max_capacitance -max_fanout -violators \
    > $out/${tag}_drv.rpt
