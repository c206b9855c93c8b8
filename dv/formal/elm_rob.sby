# elm_rob pointers and occupancy against elm_rob_props (bound into it): the management
# configuration (two dispatch and two retire slots) with 10 entries; proved by
# property-directed reachability.
[tasks]
e10

[options]
mode prove

[engines]
abc pdr

[script]
e10: read_slang -f elm_rob.f -G RobEntries=10
prep -top elm_rob_fv

[files]
elm_rob.f
../../rtl/pkg/elm_isa_pkg.sv
../../rtl/pkg/elm_pkg.sv
../../rtl/common/elm_popcount.sv
../../rtl/rob/elm_rob_bank.sv
../../rtl/rob/elm_rob.sv
elm_rob_props.sv
elm_rob_props_bind.sv
elm_rob_fv.sv
