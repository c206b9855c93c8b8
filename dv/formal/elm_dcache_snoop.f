// Sources and options of the elm_dcache_snoop proof (read_slang command file)
-D FORMAL
-D SYNTHESIS
--top elm_dcache_snoop_fv
elm_isa_pkg.sv
elm_pkg.sv
elm_dcache_snoop.sv
elm_dcache_snoop_props.sv
elm_dcache_snoop_props_bind.sv
elm_dcache_snoop_fv.sv
