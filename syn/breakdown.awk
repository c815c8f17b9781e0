# =============================================================================
# breakdown.awk : cells and bits per module from a Yosys stat -width report
# =============================================================================
# Every cell type line reads "COUNT $type_WIDTH". Arithmetic counts adders,
# subtractors, comparators and multipliers, select counts multiplexers.
/^=== / {
  module = $2
  order[++modules] = module
  next
}
/^ +[0-9]+ cells$/ {
  cells[module] = $1
  found = 1
}
/^ +[0-9]+ +\$[a-z0-9_]+_[0-9]+$/ {
  width = $2
  sub(/.*_/, "", width)
  type = $2
  sub(/_[0-9]+$/, "", type)
  bits = $1 * width
  if (type ~ /dff|dlatch/) {
    flops[module] += bits
  } else if (type ~ /^\$(add|sub|alu|neg|lt|le|gt|ge|mul|macc)$/) {
    arith[module] += bits
  } else if (type ~ /^\$(mux|pmux|bmux|shiftx|shift|shl|shr|sshl|sshr|demux)$/) {
    select[module] += bits
  }
}
END {
  if (!found) {
    print "breakdown: no cell counts in the report"
    exit 1
  }
  printf "%-48s %8s %10s %10s %10s\n", "module", "cells", "flop bits", "arith bits", "select bits"
  for (i = 1; i <= modules; i++) {
    m = order[i]
    if (m == "design") continue
    printf "%-48s %8d %10d %10d %10d\n", m, cells[m], flops[m], arith[m], select[m]
  }
}
