# elm_secded_72_64_enc with elm_secded_72_64_dec against elm_secded_props: every data word,
# every change of up to two of the 72 code bits; proved by property-directed reachability
# (a combinational check: the proof is one SAT call per property).
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f elm_secded.f
prep -top elm_secded_fv

[files]
elm_secded.f
../../rtl/common/elm_secded_72_64_enc.sv
../../rtl/common/elm_secded_72_64_dec.sv
elm_secded_props.sv
elm_secded_fv.sv
