/^=== design hierarchy ===/ { in_hierarchy = 1; next }
/^=== / {
  in_hierarchy = 0
  module = $2
  unit = design
  if (split(module, parts, "$") > 1) {
    split(parts[2], path, ".")
    unit = path[2]
  }
  if (!(unit in cells)) { order[++units] = unit }
  next
}
in_hierarchy && $3 == design && total == "" { total = $1 }
in_hierarchy { next }
/^ +[0-9]+ +[0-9.E+-]+ +cells$/ { cells[unit] += $1 }
/^ +[0-9]+ +[0-9.E+-]+ +DFF/ { flops[unit] += $1 }
/^ +[0-9]+ +[0-9.E+-]+ +fakeregfile/ { macros[unit] += $1 }
/Chip area for module/ { area[unit] += $NF }
END {
  printf "%-16s %9s %8s %7s %12s\n", "unit", "cells", "flops", "macros", "area_um2"
  for (i = 1; i <= units; i++) {
    u = order[i]
    printf "%-16s %9d %8d %7d %12.1f\n", u, cells[u], flops[u], macros[u], area[u]
    sum += cells[u]
  }
  if (total == "" && units == 1) { total = sum }
  if (total == "" || sum != total) {
    printf "Error: unit cells add up to %d, the design has %s\n", sum, total
  }
}
