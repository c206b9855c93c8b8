# elm_onehot_mux against elm_onehot_mux_props: 5 and 8 inputs of 4 bits; proved by
# property-directed reachability.
[tasks]
n5
n8

[options]
mode prove

[engines]
abc pdr

[script]
n5: read_slang -f elm_onehot_mux.f -G N=5
n8: read_slang -f elm_onehot_mux.f -G N=8
prep -top elm_onehot_mux_fv

[files]
elm_onehot_mux.f
../../rtl/common/elm_onehot_mux.sv
elm_onehot_mux_props.sv
elm_onehot_mux_fv.sv
