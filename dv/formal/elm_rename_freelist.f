// Sources and options of the elm_rename_freelist proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_rename_freelist_fv
elm_isa_pkg.sv
elm_pkg.sv
elm_rename_freelist.sv
elm_rename_freelist_props.sv
elm_rename_freelist_props_bind.sv
elm_rename_freelist_fv.sv
