// Sources and options of the elm_rr_arb proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_rr_arb_fv
elm_rr_arb.sv
elm_rr_arb_props.sv
elm_rr_arb_fv.sv
