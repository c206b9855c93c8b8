`verilator_config
// Lint waivers of the lockstep tops (two elm_core instances). Each line carries its reason.

// With two instances of elm_core, the linter (version 5.052) reports the 'flush' argument of
// the kill functions of these units as hiding elm_core's 'flush' signal, for the second
// instance only; the single-core lint of the same files does not. The functions' arguments are
// their own scope: a false report of the second instance's scope handling.
lint_off -rule VARHIDDEN -file "*rtl/issue/elm_issue.sv" -match "*flush*"
lint_off -rule VARHIDDEN -file "*rtl/issue/elm_fp_issue.sv" -match "*flush*"
lint_off -rule VARHIDDEN -file "*rtl/exu/elm_exu.sv" -match "*flush*"
lint_off -rule VARHIDDEN -file "*rtl/fpu/elm_fp_exu.sv" -match "*flush*"
lint_off -rule VARHIDDEN -file "*rtl/exu/elm_exu_wb.sv" -match "*flush*"
lint_off -rule VARHIDDEN -file "*rtl/fpu/elm_fp_exu_f2i.sv" -match "*flush*"
