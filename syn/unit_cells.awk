# standard cells and flops per unit from the units' own Yosys stat reports,
# against the unit budgets in the design document's table
FILENAME ~ /design\.rst$/ {
  if ($0 == "Cell budgets") {
    in_budgets = 1
  } else if (in_budgets && $0 ~ /^-+$/ && prev != "Cell budgets") {
    in_budgets = 0
  }
  prev = $0
  if (in_budgets && $1 ~ /^mdk_[a-z_]+$/ && $2 ~ /^[0-9,]+$/) {
    value = $2
    gsub(",", "", value)
    budget[$1] = value + 0
  }
  next
}

/^=== .* ===$/ {
  module = $2
  next
}

module != "" && $NF == "cells" {
  cells[module] = $1
}

module != "" && $NF ~ /^fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+$/ {
  macros[module] += $1
}

module != "" && $NF ~ /^(DFF|DHL|DLL|SDF)/ {
  flops[module] += $1
}

END {
  printf "%-10s %9s %8s %9s\n", "unit", "cells", "flops", "budget"
  status = 0
  count_units = split(units, order, " ")
  for (position = 1; position <= count_units; position++) {
    unit = order[position]
    if (!(unit in budget)) {
      printf "%-10s  no budget in the design document\n", unit
      status = 1
      continue
    }
    if (!(unit in cells)) {
      printf "%-10s %9s %8s %9d  missing from the reports\n", unit, "-", "-", budget[unit]
      status = 1
      continue
    }
    count = cells[unit] - macros[unit]
    total += count
    total_flops += flops[unit]
    sum_budget += budget[unit]
    mark = ""
    if (count > budget[unit]) {
      mark = "  over"
      status = 1
    }
    printf "%-10s %9d %8d %9d%s\n", unit, count, flops[unit], budget[unit], mark
  }
  printf "%-10s %9d %8d %9d\n", "total", total, total_flops, sum_budget
  exit status
}
