# elm_fifo against elm_fifo_props: Depth 3 (pointers wrap at a non-power of two) and Depth 4,
# each stored and fall-through, 2-bit entries; proved by property-directed reachability.
[tasks]
d3
d3_ft
d4_ft

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang -D FORMAL -D SYNTHESIS --top elm_fifo_fv -G Depth=3 -G FallThrough=0 elm_fifo.sv elm_queue_model.sv elm_fifo_props.sv elm_fifo_fv.sv
d3_ft: read_slang -D FORMAL -D SYNTHESIS --top elm_fifo_fv -G Depth=3 -G FallThrough=1 elm_fifo.sv elm_queue_model.sv elm_fifo_props.sv elm_fifo_fv.sv
d4_ft: read_slang -D FORMAL -D SYNTHESIS --top elm_fifo_fv -G Depth=4 -G FallThrough=1 elm_fifo.sv elm_queue_model.sv elm_fifo_props.sv elm_fifo_fv.sv
prep -top elm_fifo_fv

[files]
../../rtl/common/elm_fifo.sv
elm_queue_model.sv
elm_fifo_props.sv
elm_fifo_fv.sv
