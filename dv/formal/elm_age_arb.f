// Sources and options of the elm_age_arb proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_age_arb_fv
elm_age_arb.sv
elm_age_arb_props.sv
elm_age_arb_fv.sv
