# Called with synth_stat.txt and then the netlist. The statistics give each
# module's own cells, and the netlist gives the instance names. One module can
# serve many instances, and even instances in different units, so the units
# are found by walking the instance tree from the top.

function strip(name) {
  sub(/^\\/, "", name)
  return name
}

function walk(module, unit,    i, child_unit) {
  if (!(unit in unit_cells)) {
    order[++units] = unit
  }
  unit_cells[unit] += cells[module]
  unit_flops[unit] += flops[module]
  unit_macros[unit] += macros[module]
  unit_area[unit] += area[module]
  for (i = 1; i <= children[module]; i++) {
    child_unit = unit
    if (module == design) {
      child_unit = child_name[module, i]
      sub(/\..*/, "", child_unit)
    }
    walk(child_type[module, i], child_unit)
  }
}

# MODULE STATISTICS
FNR == NR && /^=== design hierarchy ===/ { in_hierarchy = 1; next }
FNR == NR && /^=== / { module = $2; known[module] = 1; next }
FNR == NR && in_hierarchy {
  if ($NF == design && $1 ~ /^[0-9]+$/ && total == "") {
    total = $1
  }
  next
}
FNR == NR && $1 ~ /^[0-9]+$/ {
  if ($NF == "cells") {
    cells[module] = $1
  } else if ($NF ~ /^(ASYNC_)?DFF/) {
    flops[module] += $1
  } else if ($NF ~ /^fakeregfile/) {
    macros[module] += $1
  }
}
FNR == NR && /Chip area for module/ { area[module] = $NF }
FNR == NR { next }

# INSTANCE TREE
/^module / {
  parent = strip($2)
  if ($2 !~ /^\\/) {
    sub(/\(.*/, "", parent)
  }
  netlist_modules++
  next
}
/^endmodule/ { parent = ""; next }
parent != "" && NF >= 2 && (strip($1) in known) {
  children[parent]++
  child_type[parent, children[parent]] = strip($1)
  child_name[parent, children[parent]] = strip($2)
}

END {
  if (!(design in known)) {
    printf "Error: no statistics for %s\n", design
    exit
  }
  if (!netlist_modules) {
    printf "Error: no modules in the netlist\n"
    exit
  }
  walk(design, design)

  printf "%-16s %9s %8s %7s %12s\n", "unit", "cells", "flops", "macros", "area_um2"
  for (i = 1; i <= units; i++) {
    u = order[i]
    printf "%-16s %9d %8d %7d %12.1f\n", u, unit_cells[u], unit_flops[u], unit_macros[u], unit_area[u]
    sum += unit_cells[u]
  }

  # A design with no kept submodule has no hierarchy section.
  if (total == "" && units == 1) {
    total = sum
  }
  if (total == "" || sum != total) {
    printf "Error: unit cells add up to %d, the design has %s\n", sum, total
  }
}
