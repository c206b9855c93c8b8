# Post-synthesis static timing analysis of one top: setup and recovery at the slow corner,
# hold and removal at the slow and, with ELM_STA_BC_LIBS, the fast corner.
# Environment: ELM_STA_LIBS (Liberty files of the slow corner WC, macros included),
# ELM_STA_BC_LIBS (those of the fast corner BC; optional), ELM_STA_NETLIST (the synthesized
# netlist), ELM_STA_TOP, ELM_STA_SDC, ELM_STA_OUT (report directory), ELM_STA_TAG (report
# name prefix).
# Run by OpenSTA (sta): the netlist as synthesized. Run by OpenROAD with ELM_STA_ODB (the
# flow's 1_synth.odb): the netlist after repair_design, which buffers the high-fanout nets
# that synthesis leaves with slews of several ns (the reset nets among them); this is the
# closer estimate of logic depth. No wire load and ideal clocks in both: a logic-depth check
# before placement. Recovery and removal (the reset release at the reset pins) are checked
# with the data pins; on the netlist as synthesized the reset net is one unbuffered net, so
# its recovery figure there is that net's slew, not a design figure.
# Summary (<tag>_summary.rpt): WNS, TNS and failing end points of every slow-corner max
# check (setup and recovery), WNS per path group, then per corner the worst recovery,
# removal, hold, input-port hold (minimum input delays, reset ports left out) and output-port
# hold (minimum output delays) slack and the failing end points of the min checks.

set corners {WC}
if {[info exists ::env(ELM_STA_BC_LIBS)] && $::env(ELM_STA_BC_LIBS) ne ""} {
  set corners {WC BC}
}
define_corners {*}$corners
foreach lib $::env(ELM_STA_LIBS) {
  read_liberty -corner WC $lib
}
if {[lsearch -exact $corners BC] >= 0} {
  foreach lib $::env(ELM_STA_BC_LIBS) {
    read_liberty -corner BC $lib
  }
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
report_checks -path_delay max -scenes WC -group_path_count 5 -endpoint_path_count 1 \
    -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -digits 1 \
    > $out/${tag}_paths.rpt

# The five worst register to register paths, one per end point.
if {[lsearch -exact $groups reg2reg] >= 0} {
  report_checks -path_delay max -scenes WC -path_group reg2reg -group_path_count 5 \
      -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack -fields {fanout} \
      -digits 1 > $out/${tag}_reg2reg.rpt
} else {
  set fh [open $out/${tag}_reg2reg.rpt w]
  puts $fh "no register to register path: the top has no registers"
  close $fh
}

# The worst path of each path group (macro pins and reference-clock paths stay in the clock
# groups).
report_checks -path_delay max -scenes WC -digits 1 > $out/${tag}_groups.rpt

# Worst slack of the checks selected by args at one corner ("none" when no path is found).
proc elm_worst {min_max corner args} {
  set w ""
  foreach path_end [find_timing_paths -path_delay $min_max -scenes $corner \
      -group_path_count 1 -endpoint_path_count 1 {*}$args] {
    set slack [sta::time_sta_ui [$path_end slack]]
    if {$w eq "" || $slack < $w} {
      set w $slack
    }
  }
  return [expr {$w eq "" ? "none" : [format %.1f $w]}]
}

# Ends of the reset release (asynchronous set and reset pins of the flip-flops) and the
# inputs whose hold side is the minimum input delay of a neighbour's register (every input
# but the clocks and the reset ports, whose hold side is the removal check).
set async_pins [all_registers -async_pins]
set data_ins [elm_ports_except $ins [elm_ports {rst_ni rst_ref_ni}]]

set fh [open $out/${tag}_summary.rpt w]
puts $fh "top $::env(ELM_STA_TOP)"
puts $fh "clock_period_ps $clk_period"
puts $fh "corners [join $corners ,]"
puts $fh "wns_ps [format %.1f [sta::worst_slack -max -corner WC]]"
puts $fh "tns_ps [format %.1f [sta::total_negative_slack -max -corner WC]]"
puts $fh "failing_endpoints [llength [find_timing_paths -path_delay max -scenes WC \
    -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0.0]]"
foreach group $groups {
  set worst ""
  foreach path_end [find_timing_paths -path_delay max -scenes WC -path_group $group \
      -group_path_count 1 -endpoint_path_count 1] {
    set worst [format %.1f [sta::time_sta_ui [$path_end slack]]]
  }
  if {$worst ne ""} {
    puts $fh "wns_${group}_ps $worst"
  }
}
puts $fh "reset_pins [llength $async_pins]"
foreach corner $corners {
  set c [string tolower $corner]
  if {[llength $async_pins] > 0} {
    puts $fh "${c}_recovery_wns_ps [elm_worst max $corner -to $async_pins]"
    puts $fh "${c}_removal_wns_ps [elm_worst min $corner -to $async_pins]"
  } else {
    puts $fh "${c}_recovery_wns_ps none"
    puts $fh "${c}_removal_wns_ps none"
  }
  puts $fh "${c}_hold_wns_ps [format %.1f [sta::worst_slack -min -corner $corner]]"
  puts $fh "${c}_hold_failing_endpoints [llength [find_timing_paths -path_delay min \
      -scenes $corner -group_path_count 10000000 -endpoint_path_count 1 -slack_max 0.0]]"
  puts $fh "${c}_in_hold_wns_ps [expr {[llength $data_ins] > 0 ? \
      [elm_worst min $corner -from $data_ins] : "none"}]"
  puts $fh "${c}_out_hold_wns_ps [expr {[llength $outs] > 0 ? \
      [elm_worst min $corner -to $outs] : "none"}]"
}
close $fh

# The worst hold and removal paths of each corner, one per end point; the worst paths from
# the inputs and to the outputs (port hold) and to the reset pins (recovery and removal).
sta::redirect_file_begin $out/${tag}_hold_paths.rpt
foreach corner $corners {
  puts "==== min checks (hold, removal), corner $corner"
  report_checks -path_delay min -scenes $corner -group_path_count 5 -endpoint_path_count 1 \
      -unique_paths_to_endpoint -sort_by_slack -fields {fanout} -digits 1
  if {[llength $data_ins] > 0} {
    puts "==== hold from the inputs, corner $corner"
    report_checks -path_delay min -scenes $corner -from $data_ins -group_path_count 3 \
        -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack -digits 1
  }
  if {[llength $outs] > 0} {
    puts "==== hold to the outputs, corner $corner"
    report_checks -path_delay min -scenes $corner -to $outs -group_path_count 3 \
        -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack -digits 1
  }
  if {[llength $async_pins] > 0} {
    puts "==== recovery (reset release), corner $corner"
    report_checks -path_delay max -scenes $corner -to $async_pins -group_path_count 3 \
        -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack -fields {fanout} \
        -digits 1
    puts "==== removal (reset release), corner $corner"
    report_checks -path_delay min -scenes $corner -to $async_pins -group_path_count 3 \
        -endpoint_path_count 1 -unique_paths_to_endpoint -sort_by_slack -fields {fanout} \
        -digits 1
  }
}
sta::redirect_file_end

report_check_types -scenes WC -max_slew -max_capacitance -max_fanout -violators \
    > $out/${tag}_drv.rpt
