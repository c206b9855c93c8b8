// Sources and options of the elm_rob proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_rob_fv
elm_isa_pkg.sv
elm_pkg.sv
elm_popcount.sv
elm_rob_bank.sv
elm_rob.sv
elm_rob_props.sv
elm_rob_props_bind.sv
elm_rob_fv.sv
