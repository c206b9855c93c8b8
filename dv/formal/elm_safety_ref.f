// Sources and options of the elm_safety_ref proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_safety_ref_fv
elm_safety_ref.sv
elm_safety_ref_props.sv
elm_safety_ref_props_bind.sv
elm_safety_ref_fv.sv
