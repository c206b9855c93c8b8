# elm_dcache_snoop (snoop responder) against elm_dcache_snoop_props (bound into it), with the
# full 64-byte line; proved by property-directed reachability.
[tasks]
line64

[options]
mode prove

[engines]
abc pdr

[script]
line64: read_slang -f elm_dcache_snoop.f
prep -top elm_dcache_snoop_fv

[files]
elm_dcache_snoop.f
../../rtl/pkg/elm_isa_pkg.sv
../../rtl/pkg/elm_pkg.sv
../../rtl/dcache/elm_dcache_snoop.sv
elm_dcache_snoop_props.sv
elm_dcache_snoop_props_bind.sv
elm_dcache_snoop_fv.sv
