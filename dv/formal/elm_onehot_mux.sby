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
n5: read_slang -D FORMAL -D SYNTHESIS --top elm_onehot_mux_fv -G N=5 elm_onehot_mux.sv elm_onehot_mux_props.sv elm_onehot_mux_fv.sv
n8: read_slang -D FORMAL -D SYNTHESIS --top elm_onehot_mux_fv -G N=8 elm_onehot_mux.sv elm_onehot_mux_props.sv elm_onehot_mux_fv.sv
prep -top elm_onehot_mux_fv

[files]
../../rtl/common/elm_onehot_mux.sv
elm_onehot_mux_props.sv
elm_onehot_mux_fv.sv
