# Table of the synthesis results by unit, from the summary of the synthesis
# script and the unit counts of the netlist. Every line must parse, every
# listed unit must be there, and the units must add up to the block totals,
# or the table fails.

function fail(message) {
  print "synth table: " message > "/dev/stderr"
  failed = 1
  exit 1
}

function number(text) {
  if (text !~ /^-?[0-9]+(\.[0-9]+)?$/) {
    fail(FILENAME ":" FNR " has no number where one is due: " $0)
  }
  return text + 0
}

function once(key) {
  if (key in seen) {
    fail(FILENAME ":" FNR " repeats " key)
  }
  seen[key] = 1
}

BEGIN {
  unit_count = split(units, unit_order, " ")
  for (i = 1; i <= unit_count; i++) {
    listed[unit_order[i]] = 1
  }
  extra_count = 0
}

FNR == 1 {
  file_index++
}

# Summary of the synthesis script
file_index == 1 && $1 == "top" && NF == 2 { once("top"); next }
file_index == 1 && $1 == "parameters" { once("parameters"); next }
file_index == 1 && $1 == "macro" && NF == 3 { once("macro " $2); number($3); next }
file_index == 1 && NF == 2 &&
    $1 ~ /^(standard_cells|macro_cells|cells|registers|area_um2|worst_setup_slack_ps)$/ {
  once($1)
  total[$1] = number($2)
  next
}
file_index == 1 && $1 == "unit_registers" && NF == 3 {
  once("unit_registers " $2)
  flops[$2] = number($3)
  next
}
file_index == 1 && $1 == "unit_slack_ps" && NF == 3 {
  once("unit_slack_ps " $2)
  slack[$2] = sprintf("%.1f", number($3))
  next
}

# Unit counts of the netlist
file_index == 2 && $1 == "unit" && NF == 10 && $3 == "cells" && $5 == "macros" &&
    $7 == "registers" && $9 == "area_um2" {
  once("unit " $2)
  cells[$2] = number($4)
  macros[$2] = number($6)
  registers[$2] = number($8)
  area[$2] = number($10)
  if (!($2 in listed)) {
    extra[++extra_count] = $2
  }
  next
}
{ fail(FILENAME ":" FNR " not understood: " $0) }

END {
  if (failed) {
    exit 1
  }
  if (file_index != 2) {
    fail("needs the summary and the unit counts")
  }
  split("top parameters standard_cells macro_cells cells registers area_um2 worst_setup_slack_ps",
        keys, " ")
  for (i in keys) {
    if (!(keys[i] in seen)) {
      fail(keys[i] " missing from the summary")
    }
  }
  for (i = 1; i <= unit_count; i++) {
    if (!(("unit " unit_order[i]) in seen)) {
      fail("unit " unit_order[i] " missing from the unit counts")
    }
  }

  for (i = 1; i <= extra_count; i++) {
    unit_order[unit_count + i] = extra[i]
  }
  rows = unit_count + extra_count
  line = "------------------------------------------------------------------------------"
  printf "%-22s %10s %7s %10s %11s %11s\n", "unit", "std_cells", "macros", "registers", "area_um2",
         "slack_ps"
  print line
  for (i = 1; i <= rows; i++) {
    unit = unit_order[i]
    # A unit without a timed endpoint has no slack of its own
    printf "%-22s %10d %7d %10d %11.1f %11s\n", unit, cells[unit], macros[unit], registers[unit],
           area[unit], (unit in slack) ? slack[unit] : "-"
    sum_cells += cells[unit]
    sum_macros += macros[unit]
    sum_registers += registers[unit]
    sum_area += area[unit]
  }
  print line
  printf "%-22s %10d %7d %10d %11.1f %11.1f\n", "block", total["standard_cells"], total["macro_cells"],
         total["registers"], total["area_um2"], total["worst_setup_slack_ps"]
  printf "%d cells in all, %d of them macros\n", total["cells"], total["macro_cells"]
  print "slack_ps: worst slow-corner setup slack of the paths that end in the unit (the block's"
  print "also covers the output ports), with ideal clocks and before design-rule repair"

  if (sum_cells != total["standard_cells"] || sum_macros != total["macro_cells"] ||
      sum_registers != total["registers"]) {
    fail("the units add up to " sum_cells " cells, " sum_macros " macros and " sum_registers \
         " registers, not the block totals")
  }
  if (total["standard_cells"] + total["macro_cells"] != total["cells"]) {
    fail("standard cells and macros do not add up to the cell total")
  }
  # Areas are rounded to 0.1 um2 on each line
  if (sum_area - total["area_um2"] > 0.05 * (rows + 1) ||
      total["area_um2"] - sum_area > 0.05 * (rows + 1)) {
    fail("the units add up to " sum_area " um2, not the block's " total["area_um2"])
  }
  for (unit in flops) {
    if (!(unit in registers) || registers[unit] != flops[unit]) {
      fail("unit " unit " has " flops[unit] " registers in the summary and " \
           ((unit in registers) ? registers[unit] : "none") " in the unit counts")
    }
  }
  for (unit in registers) {
    if (registers[unit] != 0 && !(unit in flops)) {
      fail("unit " unit " has registers in the unit counts only")
    }
  }
  for (unit in slack) {
    if (!(unit in cells)) {
      fail("unit " unit " has a slack but no cells")
    }
  }
}
