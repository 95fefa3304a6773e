#!/usr/bin/env bash
set -uo pipefail

cd "$(dirname "$0")/.."
build=build/unit
jobs=${JOBS:-2}
build_jobs=${BUILD_JOBS:-$(( (jobs + 1) / 2 ))}
known_file=dv/known_issues.txt

# BUILD ONE TESTBENCH
# A unit is built for the boot configuration as well when its testbench reads
# the package, into build/unit_boot.
if [[ ${1:-} == --build ]]; then
  name=${2%.boot}
  dir=$build/$2
  defines=()
  if [[ $2 == *.boot ]]; then
    dir=${build}_boot/$name
    defines=(+define+SX_BOOT)
  fi
  mkdir -p "$dir"
  if ! verilator --binary --timing --assert -Wno-fatal --x-assign unique --x-initial unique \
    -j 2 -CFLAGS -O1 "${defines[@]}" --top-module "tb_$name" -f "dv/unit/$name/tb.f" --Mdir "$dir" -o Vtb \
    > "$dir/build.log" 2>&1; then
    rm -f "$dir/Vtb"
    echo "build of $2 failed, see $dir/build.log"
  fi
  exit 0
fi

# RUN ONE SEED
# Called through xargs for every unit, build and seed.
if [[ ${1:-} == --run ]]; then
  out=$2
  name=$3
  seed=$4
  dir=$build/$name
  [[ $name == *.boot ]] && dir=${build}_boot/${name%.boot}
  log=$dir/seed_$seed.log
  status=PASS
  if [[ ! -x $dir/Vtb ]]; then
    status=FAIL
    echo "no binary, see $dir/build.log" > "$log"
  else
    timeout 600 "$dir/Vtb" +verilator+rand+reset+2 "+verilator+seed+$seed" > "$log" 2>&1
    rc=$?
    if ((rc != 0)) || ! grep -q '^TEST PASSED' "$log" ||
      grep -qE '%Error|%Fatal|Assertion failed|TEST FAILED' "$log"; then
      status=FAIL
    fi
  fi
  echo "$status $name $seed" > "$out/$name.$seed"
  exit 0
fi

results=$(mktemp -d "${TMPDIR:-/tmp}/sx_tests.XXXXXX")
trap 'rm -rf "$results"' EXIT

# TOP-LEVEL BUILD
# The harness builds while the unit testbenches build and run.
if [[ -f dv/tb/Makefile ]]; then
  mkdir -p build/tb
  ${MAKE:-make} -C dv/tb -j2 build BUILD="$PWD/build/tb" > build/tb/build.log 2>&1 &
  harness_build=$!
fi

# BUILD UNIT TESTBENCHES
# Verilator skips regeneration when sources and options are unchanged, so a
# rebuild only costs the make check. Builds run side by side, two compile
# threads each.
units=()
for dir in dv/unit/*/; do
  [[ -f $dir/tb.f ]] || continue
  name=$(basename "$dir")
  units+=("$name")
  # A builds file names the builds of a unit that exists in only some of them
  [[ -f $dir/builds ]] && ! grep -qw boot "$dir/builds" && continue
  grep -q '^rtl/sx_pkg.sv' "$dir/tb.f" && units+=("$name.boot")
done
printf '%s\n' "${units[@]}" | xargs -P "$build_jobs" -n 1 "$0" --build

# RUN UNIT TESTS
for name in "${units[@]}"; do
  seeds="1 2"
  if [[ -f dv/unit/${name%.boot}/seeds ]]; then
    seeds=$(grep -oE '^[[:space:]]*[0-9]+' "dv/unit/${name%.boot}/seeds" | tr -d ' \t')
  fi
  for seed in $seeds; do
    echo "$name $seed"
  done
done | xargs -P "$jobs" -n 2 "$0" --run "$results"

# TOP-LEVEL HARNESS
# Its lines read "PASS name seed (build)", or "FAIL name seed (build, known
# issue)" for a failure listed in its own Makefile. They are renamed to
# build/name here, and lines without a build become tb/name.
if [[ -f dv/tb/Makefile ]]; then
  wait "$harness_build"
  ${MAKE:-make} -C dv/tb test BUILD="$PWD/build/tb" > build/tb/test.log 2>&1
  rc=$?
  sed -nE \
    -e 's#^(PASS|FAIL) ([^ ]+) ([^ ]+) \((client|boot), known issue\)$#KNOWN \4/\2 \3#p' -e t \
    -e 's#^(PASS|FAIL) ([^ ]+) ([^ ]+) \((client|boot)\)$#\1 \4/\2 \3#p' -e t \
    -e 's#^(PASS|FAIL) ([^ ]+) ([^ ]+)$#\1 tb/\2 \3#p' \
    build/tb/test.log > "$results/tb"
  if ((rc != 0)) && ! grep -q '^FAIL' "$results/tb"; then
    echo "FAIL tb/make exit-$rc" >> "$results/tb"
  fi
  if [[ ! -s $results/tb ]]; then
    echo "FAIL tb/make no-results" >> "$results/tb"
  fi
  grep -q '^FAIL' "$results/tb" && echo "top-level log: build/tb/test.log"
else
  echo "note: dv/tb/Makefile not found, top-level tests not run"
fi

# REPORT
known=()
if [[ -f $known_file ]]; then
  mapfile -t known < <(sed -e 's/#.*//' -e '/^[[:space:]]*$/d' "$known_file" | awk '{print $1}')
fi

is_known() {
  local entry
  for entry in "${known[@]}"; do
    [[ $entry == "$1" ]] && return 0
  done
  return 1
}

passed=0
failed=0
expected=0
while read -r status name seed; do
  if [[ $status == KNOWN ]]; then
    echo "XFAIL $name $seed"
    expected=$((expected + 1))
  elif is_known "$name"; then
    if [[ $status == PASS ]]; then
      echo "XPASS $name $seed"
      passed=$((passed + 1))
    else
      echo "XFAIL $name $seed"
      expected=$((expected + 1))
    fi
  else
    echo "$status $name $seed"
    if [[ $status == PASS ]]; then
      passed=$((passed + 1))
    else
      failed=$((failed + 1))
      log=$build/$name/seed_$seed.log
      [[ $name == *.boot ]] && log=${build}_boot/${name%.boot}/seed_$seed.log
      [[ -f $log ]] && echo "  log: $log"
    fi
  fi
done < <(cat "$results"/* 2> /dev/null | sort -k2,2 -k3,3n)

if ((passed + failed + expected == 0)); then
  echo "no tests ran"
  failed=1
fi
((expected > 0)) && echo "$expected known-issue runs failed as expected"
echo "$passed passed, $failed failed"
((failed == 0))
