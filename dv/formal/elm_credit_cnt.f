// Sources and options of the elm_credit_cnt proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_credit_cnt_fv
elm_credit_cnt.sv
elm_credit_cnt_props.sv
elm_credit_cnt_fv.sv
