# elm_safety_records against elm_safety_records_props (bound into it): two reporting ports
# with two-entry queues and two records; bounded model check to depth 12 (property-directed
# reachability did not close within 10 minutes: the records' source, address and syndrome
# fields are in the cone of the match). Clears are free in every cycle, also in the cycle an
# event reaches the table.
[tasks]
r2p2

[options]
mode bmc
depth 12

[engines]
smtbmc boolector

[script]
r2p2: read_slang -f elm_safety_records.f -G NumRecords=2 -G NumPorts=2 -G QueueDepth=2
prep -top elm_safety_records_fv

[files]
elm_safety_records.f
../../rtl/pkg/elm_isa_pkg.sv
../../rtl/pkg/elm_pkg.sv
../../rtl/common/elm_fifo.sv
../../rtl/common/elm_rr_arb.sv
../../rtl/common/elm_lzc.sv
../../rtl/safety/elm_safety_records.sv
elm_safety_records_props.sv
elm_safety_records_props_bind.sv
elm_safety_records_fv.sv
