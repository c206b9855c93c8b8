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
n3: read_slang -D FORMAL -D SYNTHESIS --top elm_rr_arb_fv -G N=3 elm_rr_arb.sv elm_rr_arb_props.sv elm_rr_arb_fv.sv
n4: read_slang -D FORMAL -D SYNTHESIS --top elm_rr_arb_fv -G N=4 elm_rr_arb.sv elm_rr_arb_props.sv elm_rr_arb_fv.sv
n5: read_slang -D FORMAL -D SYNTHESIS --top elm_rr_arb_fv -G N=5 elm_rr_arb.sv elm_rr_arb_props.sv elm_rr_arb_fv.sv
prep -top elm_rr_arb_fv

[files]
../../rtl/common/elm_rr_arb.sv
elm_rr_arb_props.sv
elm_rr_arb_fv.sv
