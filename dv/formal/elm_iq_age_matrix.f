// Sources and options of the elm_iq_age_matrix proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_iq_age_matrix_fv
elm_iq_age_matrix.sv
elm_iq_age_matrix_props.sv
elm_iq_age_matrix_fv.sv
