# elm_fifo against elm_fifo_props: Depth 3 (pointers wrap at a non-power of two) stored and
# fall-through, Depth 4 fall-through, 2-bit entries; proved by property-directed reachability.
[tasks]
d3
d3_ft
d4_ft

[options]
mode prove

[engines]
abc pdr

[script]
d3: read_slang -f elm_fifo.f -G Depth=3 -G FallThrough=0
d3_ft: read_slang -f elm_fifo.f -G Depth=3 -G FallThrough=1
d4_ft: read_slang -f elm_fifo.f -G Depth=4 -G FallThrough=1
prep -top elm_fifo_fv

[files]
elm_fifo.f
../../rtl/common/elm_fifo.sv
elm_queue_model.sv
elm_fifo_props.sv
elm_fifo_fv.sv
