# elm_safety_ref against elm_safety_ref_props (bound into it): every input free, the
# watchdog and both sequencer limits included; complete proof by k-induction.
[tasks]
prove

[options]
mode prove
depth 8

[engines]
smtbmc boolector

[script]
read_slang -f elm_safety_ref.f
prep -top elm_safety_ref_fv

[files]
elm_safety_ref.f
../../rtl/safety/elm_safety_ref.sv
elm_safety_ref_props.sv
elm_safety_ref_props_bind.sv
elm_safety_ref_fv.sv
