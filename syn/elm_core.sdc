# Timing constraints of the Elmwood core and of each of its units, ASAP7 (units: ps).
# clk_i: core clock 400 MHz. clk_ref_i (core tops and elm_safety): safety reference clock
# 100 MHz (10 ns). The two clocks are asynchronous; every crossing enters an elm_sync first
# stage (single-bit levels, the bits of the Gray-coded fault-class counts) or is the data of an
# elm_sync_handshake, held while its request crosses. Crossings have no clock relation, so
# each is given a maximum data-path delay instead (see below) and no hold check.
# A top without clk_ref_i is a unit: one clock on clk_i, every other input and every output
# with a fifth of the period outside the unit as its maximum and the neighbour's fastest
# register as its minimum, so that setup and hold are both checked at every port. The reasons
# of every budget: doc/physical.rst.
# Written for OpenSTA (OpenROAD): port sets are built with Tcl list operations, as OpenSTA
# has no remove_from_collection.

# The flow reads the synthesis clock period from the first "set clk_period" line.
set clk_period 2500
set ref_period 10000
set io_fraction 0.2
# Maximum data-path delay of a clock-domain crossing, clock latency left out: one core period,
# below one period of either receiving clock. For a Gray-coded fault-class count (one bit
# changes at most once per core cycle) every bit's delay between 0 and this bound keeps the
# skew between its bits below one core period, so the reference domain samples a code the
# count has held (OpenSTA has no bus-skew constraint; this per-bit bound stands for it). For a
# synchronizer's first stage it keeps the routed delay from eating the resolution time.
set cdc_max_delay $clk_period

set core_io_delay [expr {$clk_period * $io_fraction}]
set ref_io_delay [expr {$ref_period * $io_fraction}]
# Minimum delays outside a port (the hold side), the same for both clocks and both corners.
# An input is driven at the earliest by a neighbour's flip-flop straight on its port: the
# fastest clock-to-output of the library's flip-flops at the fast corner, DFFHQNx1 with no load
# and an ideal clock edge, 27 ps. An output is captured at the earliest by a neighbour's
# flip-flop straight behind its port, which needs the data held for its hold time: DFFHQNx1 at
# the fast corner, 9.2 ps with ideal edges, so the output's minimum delay is -10 ps (the path
# to the port takes at least 10 ps after the edge).
set io_min_in_delay 27
set io_min_out_delay -10

# Ports of the current design matching the patterns; none is not an error (unit tops).
proc elm_ports {patterns} {
  set ports {}
  foreach pattern $patterns {
    foreach port [get_ports -quiet $pattern] {
      lappend ports $port
    }
  }
  return $ports
}

# Input delays of ports on clock clk: max on the setup side, the neighbour's minimum on the
# hold side.
proc elm_input_delay {max clk ports} {
  global io_min_in_delay
  set_input_delay -max $max -clock $clk $ports
  set_input_delay -min $io_min_in_delay -clock $clk $ports
}

proc elm_output_delay {max clk ports} {
  global io_min_out_delay
  set_output_delay -max $max -clock $clk $ports
  set_output_delay -min $io_min_out_delay -clock $clk $ports
}

# Elements of list all that are not in list drop (port objects compare by name).
proc elm_ports_except {all drop} {
  set drop_names {}
  foreach port $drop {
    lappend drop_names [get_full_name $port]
  }
  set kept {}
  foreach port $all {
    if {[lsearch -exact $drop_names [get_full_name $port]] < 0} {
      lappend kept $port
    }
  }
  return $kept
}

# A layout block without a clock port (a combinational sub-module of a unit) times its ports
# against the same clock, a virtual one.
set clk_ports [get_ports -quiet clk_i]
if {[llength $clk_ports] > 0} {
  create_clock -name clk_core -period $clk_period $clk_ports
} else {
  create_clock -name clk_core -period $clk_period
}

# Ports timed against the reference clock (core tops and elm_safety): the fault levels and
# their acknowledges, the safe-state request and grant, and elm_safety's reference-domain
# reset. fault_cls_o (the fault-class counts of a core top) is a core-domain output.
set ref_inputs [elm_ports {fault_corrected_ack_i fault_uncorrected_ack_i fault_fatal_ack_i
    safe_state_gnt_i rst_ref_ni}]
set ref_outputs [elm_ports {fault_corrected_o fault_uncorrected_o fault_fatal_o
    safe_state_req_o}]
set ref_clock_ports [elm_ports {clk_ref_i}]
set has_ref_clock [expr {[llength $ref_clock_ports] > 0}]

if {$has_ref_clock} {
  create_clock -name clk_ref -period $ref_period [get_ports clk_ref_i]
  # Crossings in both directions: the data-path bound above replaces the setup relation of
  # the two waveforms, and the hold check between unrelated edges is dropped. (Clock groups
  # would cut these paths entirely and override the bound.)
  set_max_delay -ignore_clock_latency $cdc_max_delay -from [get_clocks clk_core] \
      -to [get_clocks clk_ref]
  set_max_delay -ignore_clock_latency $cdc_max_delay -from [get_clocks clk_ref] \
      -to [get_clocks clk_core]
  set_false_path -hold -from [get_clocks clk_core] -to [get_clocks clk_ref]
  set_false_path -hold -from [get_clocks clk_ref] -to [get_clocks clk_core]
}

# Flops of the design whose full name matches regexp re (tail of the name, after the last
# hierarchy separator); cells are searched with the glob pattern pat. A flat netlist (a unit)
# names a flop by its full path, a stitched core keeps the unit instances, and the two tools
# escape the brackets differently, so the names are matched by regexp.
proc elm_flops {pat re} {
  set found [dict create]
  foreach cell [concat [get_cells -quiet $pat] [get_cells -quiet -hierarchical $pat]] {
    set name [get_full_name $cell]
    if {[regexp $re $name]} {
      dict set found $name $cell
    }
  }
  return [dict values $found]
}

# Reset synchronizers (elm_rst_sync: chain_q, then rst_q, which drives the reset pins of its
# domain; synthesis names the rst_q flop after the output it drives, rst_no). A top that holds
# them (the core tops, the split-lock tops) takes rst_ni from the pad: an asynchronous input.
# On every other top (a unit, a layout block, the Debug Module) rst_ni is the core reset
# released by rst_q on clk_i, and elm_safety's rst_ref_ni the reference reset released on
# clk_ref_i: a port of that clock like any other, so that the release is timed by recovery
# and removal checks at the top's reset pins.
set rst_chain [elm_flops *chain_q* {[./]chain_q(\\?\[[0-9]+\\?\])?[^./\[\]]*$}]
set rst_last [elm_flops *rst_* {[./]rst_(q|no)[^./\[\]]*$}]
set reset_ports [elm_ports {rst_ni}]
set pad_reset [expr {[llength $rst_chain] > 0}]
puts "elm_core.sdc: [llength $rst_chain] reset synchronizer first stages,\
    [llength $rst_last] last stages, rst_ni [expr {$pad_reset ? {asynchronous (pad)} :\
    {on clk_core}}]"
if {$pad_reset && [llength $rst_last] == 0} {
  error "elm_core.sdc: reset synchronizer first stages without a last stage (rst_q, rst_no)"
}

# Core-domain inputs and outputs (AXI, snoop, time, IDs, fault-class counts on a core top;
# every data port and the synchronized reset of a unit): a fifth of the period outside at
# most, the neighbour's fastest register at least.
set core_inputs [elm_ports_except [all_inputs] \
    [concat $clk_ports $ref_clock_ports $ref_inputs [expr {$pad_reset ? $reset_ports : {}}]]]
set core_outputs [elm_ports_except [all_outputs] $ref_outputs]
if {[llength $core_inputs] > 0} {
  elm_input_delay $core_io_delay clk_core $core_inputs
}
if {[llength $core_outputs] > 0} {
  elm_output_delay $core_io_delay clk_core $core_outputs
}

if {$has_ref_clock} {
  # Reference-domain ports (fault interface, safe state, elm_safety's reference reset).
  if {[llength $ref_inputs] > 0} {
    elm_input_delay $ref_io_delay clk_ref $ref_inputs
  }
  if {[llength $ref_outputs] > 0} {
    elm_output_delay $ref_io_delay clk_ref $ref_outputs
  }
}

# Synchronizer chains (elm_sync, the only data synchronizer of the design: elm_sync_pulse,
# elm_sync_handshake and the crossings of elm_safety use it; elm_rst_sync for the resets):
# the path from a first stage (sync_q[0], chain_q) to the next stage (sync_q[1], the next
# chain_q bit or rst_q) is bounded to a fifth of the core period, so that placement keeps the
# flops together and the next stage gets the rest of the destination period as resolution
# time for a metastable first stage (four fifths of a core period, nearly all of a reference
# period). The crossing into the first stage is bounded above (cdc_max_delay) or, for an
# asynchronous port, a false path below. The numbers found are printed, so that a run shows
# whether the constraint applied.
set sync_link_max [expr {$clk_period * $io_fraction}]

# Flops of stage <stage> of every elm_sync chain.
proc elm_sync_stage {stage} {
  return [elm_flops *sync_q* [string map [list N $stage] {sync_q\\?\[N\\?\][^./\[\]]*$}]]
}

set sync_first [elm_sync_stage 0]
set sync_second [elm_sync_stage 1]
puts "elm_core.sdc: [llength $sync_first] synchronizer first stages"
if {[llength $sync_first] > 0 && [llength $sync_second] > 0} {
  set_max_delay $sync_link_max -from $sync_first -to $sync_second
}
if {[llength $rst_chain] > 0 && [llength $rst_last] > 0} {
  set_max_delay $sync_link_max -from $rst_chain -to [concat $rst_chain $rst_last]
}

# The pad reset of a core top is asynchronous: its assertion needs no clock and its release
# enters a reset synchronizer, so its paths are false paths (the synchronizers' outputs are
# timed by recovery and removal checks). The interrupt levels of a core top go through
# elm_sync. hart_id_i and boot_addr_i are straps: the SoC holds them for as long as the core
# is out of reset (the front end fetches from it only until its first request after reset),
# so no edge of clk_i samples a change.
set async_inputs [concat [expr {$pad_reset ? $reset_ports : {}}] \
    [expr {$has_ref_clock ? [elm_ports {irq_*_i hart_id_i* boot_addr_i*}] : {}}]]
if {[llength $async_inputs] > 0} {
  set_false_path -from $async_inputs
}
