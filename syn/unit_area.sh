#!/usr/bin/env bash
# usage: bash syn/unit_area.sh STAT_REPORT [TOP]
# STAT_REPORT is synth_stat.txt of a hierarchical synthesis of TOP (vp_top by
# default).
set -uo pipefail

report=${1:?synth_stat.txt of the flow}
top=${2:-vp_top}
units="vp_mac vp_ptp vp_tod vp_dmtd vp_cal vp_servo vp_osc vp_csr"

if [ ! -s "$report" ]; then
  echo "unit area: no $report"
  exit 1
fi

# Yosys names each kept module after its source module and the instance path
# (vp_cal$vp_top.u_cal), so the source name is the part before the first $.
awk -v top="$top" -v units="$units" -v number='[0-9]+(\\.[0-9]*)?(E[-+]?[0-9]+)?' '
function fail(message) {
  print "unit area: " message
  failed = 1
}

function base(name) {
  sub(/^\\/, "", name)
  sub(/\$.*/, "", name)
  return name
}

# cells and area of a module with everything below it
function total(name, depth,    key, child) {
  if (name in done) {
    return
  }
  if (!(name in area)) {
    fail("no section for module " name)
    area[name] = 0
    cells[name] = 0
  }
  if (depth > 64) {
    fail("hierarchy deeper than 64 at " name)
    return
  }
  all_cells[name] = cells[name]
  all_area[name] = area[name]
  for (key in count) {
    split(key, child, SUBSEP)
    if (child[1] == name) {
      total(child[2], depth + 1)
      all_cells[name] += count[key] * all_cells[child[2]]
      all_area[name] += count[key] * all_area[child[2]]
    }
  }
  done[name] = 1
}

/^=== design hierarchy ===$/ {
  module = ""
  summary = 1
  next
}

/^=== .* ===$/ {
  module = $2
  if (module in area) {
    fail("module " module " reported twice")
  }
  area[module] = ""
  cells[module] = 0
  list = ""
  modules++
  next
}

summary && $0 ~ "^ *[0-9]+ +" number " +cells$" {
  report_cells = $1
  next
}

summary && /^ *Chip area for top module / {
  report_area = $NF
  next
}

module == "" {
  next
}

$0 ~ "^ *[0-9]+ +" number " +cells$" {
  cells[module] = $1
  list = "cells"
  next
}

$0 ~ "^ *[0-9]+ +(-|" number ") +submodules$" {
  list = "submodules"
  next
}

list == "submodules" && $0 ~ "^ *[0-9]+ +(-|" number ")   [^ ]+$" {
  count[module, $3] += $1
  next
}

list == "cells" && $0 ~ "^ *[0-9]+ +" number "   [^ ]+$" {
  next
}

/^ *Chip area for module / {
  value = $NF
  if (value !~ /^[0-9]+(\.[0-9]+)?$/) {
    fail("area of " module " does not parse: " $0)
  }
  area[module] = value
  list = ""
  next
}

$0 ~ "^ *([0-9]+|-) +(-|" number ") +[a-z ]+$" || /^ *\|/ || /^ *\+-+/ || /^ *of which used for sequential/ || /^ *$/ {
  list = ""
  next
}

{
  fail("unparsed line in module " module ": " $0)
}

END {
  if (modules == 0) {
    fail("no module section")
    exit 1
  }
  if (!(top in area)) {
    fail("no section for " top)
    exit 1
  }
  for (name in area) {
    if (area[name] == "") {
      fail("no area for module " name)
    }
  }

  total(top, 0)

  # every unit is exactly one direct instance of the top
  glue_cells = cells[top]
  glue_area = area[top]
  unit_count = split(units, unit_list, " ")
  for (key in count) {
    split(key, child, SUBSEP)
    if (child[1] != top) {
      continue
    }
    name = base(child[2])
    if ((" " units " ") ~ (" " name " ")) {
      if (name in unit_module || count[key] != 1) {
        fail(name " is instantiated more than once in " top)
      }
      unit_module[name] = child[2]
    } else {
      glue_cells += count[key] * all_cells[child[2]]
      glue_area += count[key] * all_area[child[2]]
    }
  }

  printf "%-10s %8s %14s %7s\n", "unit", "cells", "area (um^2)", "share"
  for (index_unit = 1; index_unit <= unit_count; index_unit++) {
    name = unit_list[index_unit]
    if (!(name in unit_module)) {
      fail("no instance of " name " in " top)
      continue
    }
    module_name = unit_module[name]
    printf "%-10s %8d %14.1f %6.1f%%\n", name, all_cells[module_name], all_area[module_name],
      100 * all_area[module_name] / all_area[top]
  }
  printf "%-10s %8d %14.1f %6.1f%%\n", "glue", glue_cells, glue_area, 100 * glue_area / all_area[top]
  printf "%-10s %8d %14.1f\n", "total", all_cells[top], all_area[top]

  # the sum must match the totals of the report itself
  if (report_cells == "" || report_area == "") {
    fail("no design hierarchy totals")
  } else {
    if (report_cells != all_cells[top]) {
      fail("cells add up to " all_cells[top] ", the report gives " report_cells)
    }
    difference = all_area[top] - report_area
    if (difference < -0.5 || difference > 0.5) {
      fail("area adds up to " all_area[top] ", the report gives " report_area)
    }
  }
  exit failed
}
' "$report"
