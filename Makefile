# The RTL lists rtl/sx_nvme_client.f and rtl/sx_nvme_boot.f are written by
# hand. A new RTL file is added to both, in the same place.

BUILDS := client boot
BUILD ?= client
TOP ?= sx_nvme

# make synth and make pnr take both builds unless BUILD is given
SELECTED_BUILDS := $(if $(filter command line environment,$(origin BUILD)),$(BUILD),$(BUILDS))

# Units of each build, as instantiated in sx_nvme
UNITS_client := sx_regs sx_ctl sx_arb sx_sqf sx_cmd sx_adm sx_prp sx_hmb sx_dma sx_buf sx_cpl sx_irq
UNITS_boot := $(filter-out sx_hmb,$(UNITS_client))

export TMPDIR := /tmp
export JOBS ?= 2
export NUM_CORES ?= $(shell nproc)

# COMPILER CACHE
# Verilator's makefiles run the compiler through ccache when it is installed.
# The base folder makes paths relative, so a copy of the tree under
# build/mutants hits the entries of the tree itself. The two include_file
# entries let ccache take headers that Verilator has just written.
ifneq ($(shell command -v ccache),)
export OBJCACHE ?= ccache
export CCACHE_DIR ?= $(CURDIR)/build/ccache
export CCACHE_BASEDIR ?= $(CURDIR)
export CCACHE_SLOPPINESS ?= pch_defines,time_macros,include_file_mtime,include_file_ctime
endif

ORFS = $(MAKE) -C $(FLOW_HOME) DESIGN_CONFIG=$(CURDIR)/syn/config.mk SX_BUILD=$(BUILD) SX_TOP=$(TOP) \
  WORK_HOME=$(CURDIR)/build/orfs
SYNTH_RESULTS ?= build/orfs/results/asap7/$(TOP)_$(BUILD)/base
SYNTH_REPORTS ?= build/orfs/reports/asap7/$(TOP)_$(BUILD)/base

# read_slang drives an array element that is assigned only under reset with
# an all-x buffer, which synthesis may resolve to any value, so the design as
# read is written out and such buffers are counted.
ELAB_SCRIPT = read_verilog -lib syn/macros_bb.v; \
  read_slang -f rtl/sx_nvme_$*.f --top sx_nvme; \
  hierarchy -top sx_nvme; write_rtlil build/elab/$*.il; proc; flatten; \
  select -assert-none t:$$dlatch t:$$adlatch t:$$dlatchsr t:$$sr; \
  check -assert; \
  $(FTL_PATH_SCRIPT)

# FTL SAME-CYCLE PATHS
# No FTL stream output may depend in the same cycle on an FTL input other than
# the valid and payload of its own stream, and no FTL input may reach sx_adm
# or sx_regs in the same cycle. Every flop, latch and RAM macro (fakeram and
# fakeregfile, both read on a clock edge) is removed and what is left is
# taken to single-bit gates, so the output cone of an input holds only its
# same-cycle paths. The named wires of sx_adm and sx_regs are kept first,
# because logic that fed only the removed flops would be cleaned away with
# them.
FTL_PATH_SCRIPT = select -assert-min 1 w:u_adm.*; select -assert-min 1 w:u_regs.*; \
  setattr -set keep 1 w:u_adm.* w:u_regs.*; \
  delete t:$$*dff* t:$$*dlatch* t:$$sr t:fakeram* t:fakeregfile*; opt_clean; techmap; opt_clean; \
  splitnets; \
  select -assert-count 6 i:ftl_*; select -assert-count 6 o:ftl_*; \
  select -assert-none i:ftl_* %co* w:ftl_cmd_valid_o w:ftl_cmd_o %u w:ftl_done_valid_o %u \
    w:ftl_done_o %u %i; \
  select -assert-none i:ftl_* w:ftl_xfer_valid_i w:ftl_xfer_i %u %d %co* w:ftl_xfer_ready_o %i; \
  select -assert-none i:ftl_* w:ftl_cpl_valid_i w:ftl_cpl_i %u %d %co* w:ftl_cpl_ready_o %i; \
  select -assert-none i:ftl_* %co* w:u_adm.* w:u_regs.* %u %i

.PHONY: all lint test coverage perf elab synth synth-build area sta pnr pnr-unit gls model formal mutants clean check-flow

all: lint test elab

# LINT
lint: $(addprefix lint-,$(BUILDS))

lint-%:
	verilator --lint-only -Wall --top-module sx_nvme -f rtl/sx_nvme_$*.f rtl/lint.vlt
	slang -q -Werror --top sx_nvme -f rtl/sx_nvme_$*.f

# TEST
test:
	MAKE="$(MAKE)" scripts/run_tests.sh

# COVERAGE
# Reports the data that the last make test wrote, so it runs after it and
# simulates nothing itself.
coverage:
	scripts/run_tests.sh --coverage

# PERFORMANCE
# The use-case figures over 20,000 commands per direction on both builds, in a
# build of the harness without coverage. Too long for CI.
perf:
	$(MAKE) -C dv/tb perf BUILD=$(CURDIR)/build/perf COVERAGE=0

# ELABORATION
elab: $(addprefix elab-,$(BUILDS))

elab-%:
	@mkdir -p build/elab
	yosys -q -l build/elab/$*.log -p '$(ELAB_SCRIPT)'
	@awk '/cell \$$buf/ { buf = 1; next } buf && /connect \\A [0-9]+.x+$$/ { print; bad++ } /^  end/ { buf = 0 } \
	  END { if (bad) { print bad " array elements driven by x"; exit 1 } }' build/elab/$*.il
	@echo "elab $*: no latch, loop, undriven, x-driven or multiply driven net, no FTL same-cycle path"

# SYNTHESIS AND LAYOUT
check-flow:
	@test -d "$(FLOW_HOME)/platforms/asap7" || \
	  { echo "FLOW_HOME must point at the OpenROAD flow scripts"; exit 1; }
	@test -n "$(filter $(BUILD),$(BUILDS))" || { echo "BUILD must be client or boot"; exit 1; }

synth: check-flow
	@status=0; for build in $(SELECTED_BUILDS); do \
	  $(MAKE) synth-build BUILD=$$build || status=1; \
	done; exit $$status

synth-build: check-flow
	$(ORFS) synth
	$(MAKE) area

area: check-flow
	scripts/area.sh $(SYNTH_REPORTS)/synth_stat.txt $(BUILD) $(TOP)

# Setup at the slow corner on the synthesized netlist, before placement
sta: check-flow
	@mkdir -p build/sta
	@test -f $(SYNTH_RESULTS)/1_2_yosys.v || { echo "no netlist in $(SYNTH_RESULTS)"; exit 1; }
	@SX_LIBS="$$($(ORFS) -s print-LIB_FILES | sed -n 's/^LIB_FILES: //p')" \
	  SX_NETLIST=$(SYNTH_RESULTS)/1_2_yosys.v SX_TOP=$(TOP) SX_SDC=syn/constraint.sdc \
	  SX_REPORT=build/sta/$(TOP)_$(BUILD)_paths.txt \
	  sta -no_init -no_splash -exit scripts/sta.tcl > build/sta/$(TOP)_$(BUILD).log 2>&1; \
	  status=$$?; grep -v -e '^Warning' -e '^OpenSTA' build/sta/$(TOP)_$(BUILD).log; exit $$status

# A whole build does not fit one layout run in 24 GiB, so TOP=sx_nvme lays
# out every unit of the build alone, one unit at a time, and fails when any
# unit fails. Each unit runs through detailed route and finish, and then the
# pass check on the flow's own reports.
PNR_RUNS = $(if $(filter sx_nvme,$(TOP)), \
  $(foreach build,$(SELECTED_BUILDS),$(addsuffix :$(build),$(UNITS_$(build)))), \
  $(foreach build,$(SELECTED_BUILDS),$(if $(filter $(TOP),$(UNITS_$(build))),$(TOP):$(build))))
INSTANCED_UNITS = $(sort $(shell sed -n 's/^ *\(sx_[a-z_]*\) ..$$/\1/p' rtl/sx_nvme.sv))

pnr: check-flow
	@test "$(INSTANCED_UNITS)" = "$(sort $(UNITS_client))" || \
	  { echo "units of sx_nvme: $(INSTANCED_UNITS), UNITS_client: $(UNITS_client)"; exit 1; }
	@test -n "$(strip $(PNR_RUNS))" || { echo "$(TOP) is no unit of $(SELECTED_BUILDS)"; exit 1; }
	@mkdir -p build/pnr
	@status=0; for run in $(PNR_RUNS); do \
	  unit=$${run%:*}; build=$${run#*:}; log=build/pnr/$${unit}_$$build.log; \
	  echo "pnr $$unit $$build: $$log"; \
	  $(MAKE) pnr-unit TOP=$$unit BUILD=$$build > $$log 2>&1 || status=1; \
	  grep -E '^(cells|WC|BC|unrouted|flow metrics|pnr:)' $$log || { tail -n 20 $$log; status=1; }; \
	done; exit $$status

pnr-unit: check-flow
	$(ORFS) finish
	$(ORFS) run RUN_SCRIPT=$(CURDIR)/scripts/pnr_report.tcl RUN_LOG_NAME_STEM=7_pnr_report

# GATE-LEVEL SIMULATION
# Each build's netlist runs one top-level test and the reset check from X.
# A netlist older than the RTL is synthesized again first.
SYNTH_INPUTS = $(wildcard rtl/*.sv rtl/common/*.sv rtl/*.f) syn/config.mk syn/keep_units.tcl

build/orfs/results/asap7/sx_nvme_%/base/1_2_yosys.v: $(SYNTH_INPUTS)
	$(MAKE) synth BUILD=$* TOP=sx_nvme

gls: check-flow $(foreach build,$(BUILDS),build/orfs/results/asap7/sx_nvme_$(build)/base/1_2_yosys.v)
	@status=0; for build in $(BUILDS); do \
	  $(MAKE) -s -C dv/tb gls GLS_BUILD=$$build BUILD=$(CURDIR)/build || status=1; \
	done; exit $$status

# FORMAL MODELS AND PROOFS
model:
	$(MAKE) -C dv/model

formal:
	$(MAKE) -C dv/formal JOBS=$(JOBS)

# MUTANTS
mutants:
	scripts/mutants.py run

clean:
	rm -rf build
