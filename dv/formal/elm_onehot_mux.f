// Sources and options of the elm_onehot_mux proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_onehot_mux_fv
elm_onehot_mux.sv
elm_onehot_mux_props.sv
elm_onehot_mux_fv.sv
