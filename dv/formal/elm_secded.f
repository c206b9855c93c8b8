// Sources and options of the elm_secded proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_secded_fv
elm_secded_72_64_enc.sv
elm_secded_72_64_dec.sv
elm_secded_props.sv
elm_secded_fv.sv
