// Sources and options of the elm_fifo proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_fifo_fv
elm_fifo.sv
elm_queue_model.sv
elm_fifo_props.sv
elm_fifo_fv.sv
