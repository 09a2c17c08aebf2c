# figures of every kept unit of a synthesized design, one line per instance
# usage: awk -v top=TOP -f synth_units.awk NETLIST NETLIST MODULES
#   NETLIST is read twice: first for the module names, then for the instances
#   MODULES is report_cell_usage by module, whose figures leave out the submodules
# Exits 1 when a module has no figures, a kept module is never instantiated or the
# units do not add up to the whole design.

function walk(module, path,    i, child_path) {
  placed[module] = 1
  line_count++
  line_path[line_count] = path
  line_module[line_count] = module
  for (i = 1; i <= child_count[module]; i++) {
    child_path = (path == "" ? "" : path "/") child_instance[module, i]
    walk(child_module[module, i], child_path)
  }
}

FNR == 1 { file++ }

# module names
file == 1 && /^module / {
  name = $2
  sub(/\(.*/, "", name)
  defined[name] = 1
  next
}

# instances of modules of the netlist
file == 2 && /^module / {
  current = $2
  sub(/\(.*/, "", current)
  next
}
file == 2 && /^endmodule/ {
  current = ""
  next
}
file == 2 && current != "" && ($1 in defined) && NF >= 2 {
  instance = $2
  sub(/^\\/, "", instance)
  child_count[current]++
  child_module[current, child_count[current]] = $1
  child_instance[current, child_count[current]] = instance
  next
}

# cell usage by module
file == 3 && /^=== .* ===$/ {
  section = $2
  next
}
file == 3 && section != "" && $3 == "cells" {
  if (section == "design") {
    total_cells = $1
    total_area = $2
  } else {
    cells[section] = $1
    area[section] = $2
    registers[section] += 0
  }
  next
}
file == 3 && section != "" && section != "design" && NF == 3 && $1 ~ /^[0-9]+$/ && $3 ~ /^(DFF|SDF|ASYNC_DFF|DHL|DLL)/ {
  registers[section] += $1
  next
}

END {
  if (!(top in cells)) {
    print "synth_units: no figures for the top " top > "/dev/stderr"
    exit 1
  }
  # a design of one module has no hierarchy section
  if (total_cells == "") {
    for (name in cells) {
      modules++
    }
    if (modules != 1) {
      print "synth_units: no hierarchy section for a design of " modules " modules" > "/dev/stderr"
      exit 1
    }
    total_cells = cells[top]
    total_area = area[top]
  }
  walk(top, "")
  for (name in cells) {
    if (!(name in placed)) {
      print "synth_units: module " name " has figures but no instance under " top > "/dev/stderr"
      exit 1
    }
  }
  printf "%-40s %-36s %10s %10s %12s\n", "instance", "module", "cells", "registers", "area_um2"
  for (i = 1; i <= line_count; i++) {
    module = line_module[i]
    if (!(module in cells)) {
      print "synth_units: no figures for module " module > "/dev/stderr"
      exit 1
    }
    printf "%-40s %-36s %10d %10d %12.3f\n", (line_path[i] == "" ? "(top, outside the kept units)" : line_path[i]), \
      module, cells[module], registers[module], area[module]
    sum_cells += cells[module]
    sum_registers += registers[module]
    sum_area += area[module]
  }
  printf "%-40s %-36s %10d %10d %12.3f\n", "(all)", top, sum_cells, sum_registers, sum_area
  if (sum_cells != total_cells || (sum_area - total_area) ^ 2 > 1) {
    printf "synth_units: units add up to %d cells and %.3f um2, the design has %d and %.3f\n", \
      sum_cells, sum_area, total_cells, total_area > "/dev/stderr"
    exit 1
  }
}
