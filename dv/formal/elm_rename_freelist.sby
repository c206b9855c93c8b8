# elm_rename_freelist against elm_rename_freelist_props (bound into it): 6 entries (the
# index wraps by compare at a non-power of two), two pops and two pushes per cycle, two
# checkpoints; proved by property-directed reachability.
[tasks]
e6

[options]
mode prove

[engines]
abc pdr

[script]
e6: read_slang -f elm_rename_freelist.f -G Entries=6 -G FirstPreg=2 -G NumPop=2 -G NumPush=2 -G NumCkpt=2
prep -top elm_rename_freelist_fv

[files]
elm_rename_freelist.f
../../rtl/pkg/elm_isa_pkg.sv
../../rtl/pkg/elm_pkg.sv
../../rtl/rename/elm_rename_freelist.sv
elm_rename_freelist_props.sv
elm_rename_freelist_props_bind.sv
elm_rename_freelist_fv.sv
