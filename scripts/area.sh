#!/usr/bin/env bash
set -euo pipefail

report=$1
limit=$2

if [[ ! -f $report ]]; then
  echo "no synthesis report at $report"
  exit 1
fi

# Slang names every module after its instance path (sx_fifo$sx_nvme.u_adm.u_done),
# so a module belongs to the unit of the first instance below sx_nvme.
awk -v limit="$limit" '
  function fail(message) { print message; failed = 1; exit 1 }

  /^=== design hierarchy ===/ { module = ""; listing = 0; next }
  /^=== .* ===$/ {
    module = $2
    unit = "top"
    if (module ~ /\$sx_nvme\./) {
      path = substr(module, index(module, "$sx_nvme.") + 9)
      split(path, parts, ".")
      unit = parts[1]
      if (path == parts[1]) name[unit] = substr(module, 1, index(module, "$") - 1)
    }
    units[unit] = 1
    sections++
    listing = 0
    next
  }
  module != "" && $NF == "cells" { listing = 1; next }
  !listing || NF != 3 || $1 !~ /^[0-9]+$/ { next }
  $3 ~ /^fake(ram|regfile)/ {
    macros[unit] += $1
    kind[$3] += $1
    next
  }
  $3 ~ /_ASAP7_/ {
    cells[unit] += $1
    total += $1
    if ($3 ~ /^(ASYNC_)?DFF|^SDF/) { flops[unit] += $1; flop_total += $1 }
    next
  }
  $3 !~ /\$/ && $3 != "submodules" { fail("unknown cell type " $3 " in " module) }

  END {
    if (failed) exit 1
    if (sections < 2) fail("the report has no unit modules, so synthesis flattened the units")
    printf "%-14s %9s %8s %7s\n", "unit", "cells", "flops", "macros"
    for (unit in units) if (unit != "top") order[++count] = unit
    for (i = 2; i <= count; i++)
      for (j = i; j > 1 && name[order[j - 1]] > name[order[j]]; j--) {
        swap = order[j]; order[j] = order[j - 1]; order[j - 1] = swap
      }
    order[++count] = "top"
    name["top"] = "sx_nvme (top)"
    for (i = 1; i <= count; i++) {
      unit = order[i]
      printf "%-14s %9d %8d %7d\n", name[unit], cells[unit], flops[unit], macros[unit]
    }
    printf "%-14s %9d %8d\n", "total", total, flop_total
    bytes = 0
    for (type in kind) {
      split(type, shape, "_")
      split(shape[2], size, "x")
      bits = size[1] * size[2]
      bytes += kind[type] * bits / 8
      printf "RAM macro %-20s %3d x %6d bytes\n", type, kind[type], bits / 8
    }
    printf "SRAM in macros: %d bytes\n", bytes
    printf "cells %d without RAM macros (limit %d)\n", total, limit
    exit total > limit
  }' "$report"
