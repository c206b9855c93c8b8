// Sources and options of the elm_safety_records proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_safety_records_fv
elm_isa_pkg.sv
elm_pkg.sv
elm_fifo.sv
elm_rr_arb.sv
elm_lzc.sv
elm_safety_records.sv
elm_safety_records_props.sv
elm_safety_records_props_bind.sv
elm_safety_records_fv.sv
