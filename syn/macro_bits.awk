# macro bits and standard cells from a flat Yosys stat report
$NF ~ /^fake(ram|regfile)[0-9]*_[0-9]+x[0-9]+$/ {
  count = split($NF, name, "_")
  split(name[count], size, "x")
  macros += $1
  bits += $1 * size[1] * size[2]
}
$NF == "cells" {
  cells = $1
}
END {
  printf "macros %d, macro bits %d, standard cells %d\n", macros, bits, cells - macros
}
