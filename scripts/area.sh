#!/usr/bin/env bash
set -euo pipefail

report=$1
build=$2
top=${3:-sx_nvme}
budgets=$(dirname "$0")/../syn/budgets.txt

if [[ ! -f $report ]]; then
  echo "no synthesis report at $report"
  exit 1
fi

# Slang names every module after its instance path (sx_fifo$sx_nvme.u_adm.u_done),
# so a module belongs to the unit of the first instance below the top.
awk -v build="$build" -v top="$top" '
  function fail(message) { print message; failed = 1; exit 1 }

  FNR == NR {
    if ($0 ~ /^#/ || NF < 3) next
    budget[$1] = (build == "boot") ? $2 : $3
    next
  }

  /^=== design hierarchy ===/ { module = ""; listing = 0; next }
  /^=== .* ===$/ {
    module = $2
    unit = "top"
    marker = "$" top "."
    if (index(module, marker)) {
      path = substr(module, index(module, marker) + length(marker))
      sub(/^g_[A-Za-z0-9_]*\./, "", path)  # a unit inside a generate block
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
    split($3, shape, "_")
    split(shape[2], size, "x")
    bytes = $1 * size[1] * size[2] / 8
    macro_bytes[unit] += bytes
    macro_total += bytes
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
    if (!(top in budget)) fail("no budget for " top " in syn/budgets.txt")
    if (sections < 2) fail("the report has no unit modules, so synthesis flattened the units")
    printf "%-16s %9s %9s %8s %12s\n", "unit", "cells", "budget", "flops", "macro bytes"
    for (unit in units) if (unit != "top") order[++count] = unit
    for (i = 2; i <= count; i++)
      for (j = i; j > 1 && name[order[j - 1]] > name[order[j]]; j--) {
        swap = order[j]; order[j] = order[j - 1]; order[j - 1] = swap
      }
    order[++count] = "top"
    name["top"] = top " (top)"
    over = 0
    for (i = 1; i <= count; i++) {
      unit = order[i]
      limit = ""
      if (top == "sx_nvme" && name[unit] in budget) {
        limit = budget[name[unit]]
        if (cells[unit] > limit) over++
      }
      printf "%-16s %9d %9s %8d %12d\n", name[unit], cells[unit], limit, flops[unit], macro_bytes[unit]
    }
    printf "%-16s %9d %9d %8d %12d\n", "total", total, budget[top], flop_total, macro_total
    for (type in kind) printf "RAM macro %-20s %3d\n", type, kind[type]
    printf "cells %d without RAM macros (limit %d), %d units over budget\n", total, budget[top], over
    printf "SRAM in macros %d bytes (limit %d)\n", macro_total, budget["macros"]
    exit (total > budget[top] || macro_total > budget["macros"])
  }' "$budgets" "$report"
