# elm_iq_age_matrix (issue-queue age matrix) against elm_iq_age_matrix_props: 4 entries with
# 2 allocation slots, 6 entries with 3; proved by property-directed reachability.
[tasks]
n4s2
n6s3

[options]
mode prove

[engines]
abc pdr

[script]
n4s2: read_slang -f elm_iq_age_matrix.f -G N=4 -G Slots=2
n6s3: read_slang -f elm_iq_age_matrix.f -G N=6 -G Slots=3
prep -top elm_iq_age_matrix_fv

[files]
elm_iq_age_matrix.f
../../rtl/issue/elm_iq_age_matrix.sv
elm_iq_age_matrix_props.sv
elm_iq_age_matrix_fv.sv
