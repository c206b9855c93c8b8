# elm_rr_arb against elm_rr_arb_props for 3, 4 and 5 requesters; proved by property-directed
# reachability.
[tasks]
n3
n4
n5

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang -f elm_rr_arb.f -G N=3
n4: read_slang -f elm_rr_arb.f -G N=4
n5: read_slang -f elm_rr_arb.f -G N=5
prep -top elm_rr_arb_fv

[files]
elm_rr_arb.f
../../rtl/common/elm_rr_arb.sv
elm_rr_arb_props.sv
elm_rr_arb_fv.sv
