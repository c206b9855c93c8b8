# Canonicalize step of the synthesis of one layout block (syn/syn.mk synth-block-<block>): the
# flow's SYNTH_CANONICALIZE_TCL, run by Yosys after the block's unit is elaborated (read_slang,
# --keep-hierarchy, the unit's Cfg and parameters). read_slang names a module of the hierarchy
# <module>$<path of its first instance>, one module per parameterization, so the block's module
# is a sub-module with the parameters of its instance in the unit. The block's line of the plan
# (syn/pnr_blocks.py plan) names that module and, for a glue block, the child instances cut out:
# each is removed and its ports become ports of the block (expose -evert, named
# <instance>__<port>, the instance name with every character other than a letter, digit or
# underscore an underscore). The block's module becomes the top under the block's name, the flow's
# DESIGN_NAME of the block's synthesis and layout.
# Environment: ELM_BLOCK (block name), ELM_BLOCK_PLAN (plan file), RESULTS_DIR.
# Fails when the plan has no line for the block or the module or a cut instance is missing.

set block $::env(ELM_BLOCK)
set module ""
set cut {}
set fh [open $::env(ELM_BLOCK_PLAN) r]
foreach line [split [read $fh] "\n"] {
  # plan line: <block> <unit> <module> [<cut instance>...]
  if {[lindex $line 0] eq $block} {
    set module [lindex $line 2]
    set cut [lrange $line 3 end]
  }
}
close $fh
if {$module eq ""} {
  error "block_extract: no plan line for $block in $::env(ELM_BLOCK_PLAN)"
}

yosys hierarchy -top $module
foreach inst $cut {
  # the instance is renamed first: a name from a generate scope holds brackets and dots
  set flat [regsub -all {[^A-Za-z0-9_]} $inst _]
  if {$flat ne $inst} {
    yosys cd $module
    yosys rename $inst $flat
    yosys cd
  }
  set sel [yosys tee -q -s result.string select -list "=$module/c:$flat"]
  if {[string trim $sel] eq ""} {
    error "block_extract: $module has no instance $inst"
  }
  puts "block_extract: $block: instance $inst cut out, its ports become block ports"
  yosys expose -evert -sep __ "=$module/c:$flat"
}
yosys rename $module $block
yosys hierarchy -check -top $block
