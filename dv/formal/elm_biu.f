// Sources and options of the elm_biu proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_biu_fv
elm_isa_pkg.sv
elm_pkg.sv
elm_fifo.sv
elm_lzc.sv
elm_rr_arb.sv
elm_spill_reg.sv
elm_biu_arb.sv
elm_biu_timers.sv
elm_biu_req_chan.sv
elm_biu.sv
elm_biu_props.sv
elm_biu_props_bind.sv
elm_biu_fv.sv
