# =============================================================================
# breakdown_gates.awk : cells, flops and area per module from Yosys stat
# =============================================================================
/^=== / {
  module = $2
  if (module == "design") {
    module = "total"
  }
  order[++modules] = module
  next
}
/^ +[0-9]+ +[0-9.E+]+ cells$/ {
  cells[module] = $1
  found = 1
}
/^ +[0-9]+ +[0-9.E+]+ +sg13g2_(dfrbp|dfrbpq|sdfbbp|dllr|dlhq|dfrb)/ {
  flops[module] += $1
}
/Chip area for (top )?module/ {
  area[module] = $NF
}
END {
  if (!found) {
    print "breakdown: no cell counts in the report"
    exit 1
  }
  printf "%-48s %8s %8s %12s\n", "module", "cells", "flops", "area (um2)"
  for (i = 1; i <= modules; i++) {
    m = order[i]
    printf "%-48s %8d %8d %12.0f\n", m, cells[m], flops[m], area[m]
  }
}
