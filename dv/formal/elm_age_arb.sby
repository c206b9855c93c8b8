# elm_age_arb against elm_age_arb_props: 3 requesters (padded tree), 4 and 8 requesters,
# 4-bit ages (wrap bit and 3 index bits); proved by property-directed reachability.
[tasks]
n3
n4
n8

[options]
mode prove

[engines]
abc pdr

[script]
n3: read_slang -f elm_age_arb.f -G N=3 -G AgeW=4
n4: read_slang -f elm_age_arb.f -G N=4 -G AgeW=4
n8: read_slang -f elm_age_arb.f -G N=8 -G AgeW=4
prep -top elm_age_arb_fv

[files]
elm_age_arb.f
../../rtl/common/elm_age_arb.sv
elm_age_arb_props.sv
elm_age_arb_fv.sv
