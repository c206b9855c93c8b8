# Timing constraints of the split-lock tops (elm_lockstep_mgmt, elm_lockstep_app), ASAP7 (ps):
# those of the core tops (elm_core.sdc, read first), with the port names of the two port
# sets. The fault levels and their acknowledges, the safe-state requests and the safe-state
# grants of both port sets are reference-domain ports (elm_core.sdc names those of a core
# top); the identity straps of both port sets and the mode strap are static around the reset
# (the lockstep chapter), as hart_id_i and boot_addr_i of a core top.

source [file join [file dirname [info script]] elm_core.sdc]

set ls_ref_inputs [elm_ports {fault_corrected_ack_a_i fault_uncorrected_ack_a_i
    fault_fatal_ack_a_i fault_corrected_ack_b_i fault_uncorrected_ack_b_i fault_fatal_ack_b_i
    safe_state_gnt_a_i safe_state_gnt_b_i}]
set ls_ref_outputs [elm_ports {fault_corrected_a_o fault_uncorrected_a_o fault_fatal_a_o
    fault_corrected_b_o fault_uncorrected_b_o fault_fatal_b_o safe_state_req_a_o
    safe_state_req_b_o}]
unset_input_delay -clock clk_core $ls_ref_inputs
elm_input_delay $ref_io_delay clk_ref $ls_ref_inputs
unset_output_delay -clock clk_core $ls_ref_outputs
elm_output_delay $ref_io_delay clk_ref $ls_ref_outputs
set_false_path -from [elm_ports {hart_id_a_i* hart_id_b_i* boot_addr_a_i* boot_addr_b_i*
    lock_mode_i}]
