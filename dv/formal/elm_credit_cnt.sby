# elm_credit_cnt against elm_credit_cnt_props: 3 credits taken and given two at a time, and
# 8 credits one at a time; proved by property-directed reachability.
[tasks]
c3t2
c8t1

[options]
mode prove

[engines]
abc pdr

[script]
c3t2: read_slang -f elm_credit_cnt.f -G MaxCredits=3 -G MaxTake=2 -G MaxGive=2
c8t1: read_slang -f elm_credit_cnt.f -G MaxCredits=8 -G MaxTake=1 -G MaxGive=1
prep -top elm_credit_cnt_fv

[files]
elm_credit_cnt.f
../../rtl/common/elm_credit_cnt.sv
elm_credit_cnt_props.sv
elm_credit_cnt_fv.sv
