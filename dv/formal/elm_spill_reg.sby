# elm_spill_reg against elm_spill_reg_props, 2-bit entries; proved by property-directed
# reachability.
[options]
mode prove

[engines]
abc pdr

[script]
read_slang -f elm_spill_reg.f
prep -top elm_spill_reg_fv

[files]
elm_spill_reg.f
../../rtl/common/elm_spill_reg.sv
elm_queue_model.sv
elm_spill_reg_props.sv
elm_spill_reg_fv.sv
