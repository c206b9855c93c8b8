# elm_biu AXI4 master rules against elm_biu_props (bound into it), in the management
# configuration (four AXI IDs); bounded model check to depth 8 (property-directed
# reachability did not close within 15 minutes: the line data of the write path is in the
# cone of the W payload rule).
[tasks]
ids4

[options]
mode bmc
depth 8

[engines]
smtbmc boolector

[script]
ids4: read_slang -f elm_biu.f
prep -top elm_biu_fv

[files]
elm_biu.f
../../rtl/pkg/elm_isa_pkg.sv
../../rtl/pkg/elm_pkg.sv
../../rtl/common/elm_fifo.sv
../../rtl/common/elm_lzc.sv
../../rtl/common/elm_rr_arb.sv
../../rtl/common/elm_spill_reg.sv
../../rtl/biu/elm_biu_arb.sv
../../rtl/biu/elm_biu_timers.sv
../../rtl/biu/elm_biu_req_chan.sv
../../rtl/biu/elm_biu.sv
elm_biu_props.sv
elm_biu_props_bind.sv
elm_biu_fv.sv
