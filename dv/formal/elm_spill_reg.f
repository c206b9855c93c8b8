// Sources and options of the elm_spill_reg proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_spill_reg_fv
elm_spill_reg.sv
elm_queue_model.sv
elm_spill_reg_props.sv
elm_spill_reg_fv.sv
