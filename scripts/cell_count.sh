#!/usr/bin/env bash
set -euo pipefail

# Cells in a flattened Yosys stat report, less the RAM macros, against a limit.
report=$1
limit=$2

if [[ ! -f $report ]]; then
  echo "no synthesis report at $report"
  exit 1
fi

read -r total macros < <(awk '
  $NF == "cells" && $1 ~ /^[0-9]+$/ { total = $1; sections++ }
  $NF ~ /^fake(ram|regfile)/ && $1 ~ /^[0-9]+$/ { macros += $1 }
  END { if (sections == 1) print total - macros, macros + 0 }' "$report") ||
  true

if [[ -z ${total:-} ]]; then
  echo "expected exactly one cell summary in $report"
  exit 1
fi

echo "cells $total (limit $limit), RAM macros $macros"
((total <= limit))
