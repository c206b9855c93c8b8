# line_pool.awk: prints FILE:LINE for every line of the given RTL files that can carry a
# one-line mutant: an assignment, a condition, a case selector or a conditional operator,
# outside comments, declarations, loop headers and the `ifndef SYNTHESIS assertion blocks.
# The mutant draw of mutants.tsv shuffles this list once (command in its header).
FNR == 1 { skip = 0 }
/`ifndef SYNTHESIS/ { skip = 1 }
skip && /`endif/ { skip = 0; next }
skip { next }
/^[ \t]*\/\// { next }
/^[ \t]*(localparam|parameter|input|output|typedef|function|import|for \(|\.|\$fatal)/ { next }
/(<=|[^=!<>]=[^=]|\?|if \(|case \()/ { print FILENAME ":" FNR }
