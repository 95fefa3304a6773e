ROOT    := $(abspath ../..)
BUILD   ?= $(ROOT)/build
TB      := $(ROOT)/dv/tb
TRACE   ?= 0

VERILATOR ?= verilator
CXX       ?= g++

SOURCES := tb_main.cpp tests.cpp tests_sriov.cpp tests_functions.cpp tests_fn_limits.cpp tests_common.cpp tests_reset.cpp tests_features.cpp tests_storm.cpp tests_ownership.cpp \
           tests_ftlrules.cpp tests_fwack.cpp tests_msix_drain.cpp tests_abort_rules.cpp tests_review_fn.cpp \
           tests_admin_drain.cpp tests_exact_access.cpp tests_head_retire.cpp env.cpp host_mem.cpp \
           ref_model.cpp ftl_model.cpp fw_model.cpp host_driver.cpp tb_types.cpp
HEADERS := $(wildcard $(TB)/*.h)
RTL     := $(wildcard $(ROOT)/rtl/*.sv $(ROOT)/rtl/common/*.sv) $(ROOT)/rtl/sx_nvme_client.f \
           $(ROOT)/rtl/sx_nvme_boot.f $(TB)/tb_top.sv

VFLAGS := --cc --exe --build --assert --x-assign unique --x-initial unique -j 2 \
          -Wno-fatal -Wno-lint -Wno-style --top-module tb_top \
          -CFLAGS "-std=c++17 -I$(TB)"
ifeq ($(TRACE),1)
VFLAGS += --trace-fst -CFLAGS -DTB_TRACE
endif

# With COVERAGE=1 every run writes its line, branch and cover-point data to
# COVER_DIR, and a run that leaves no data file fails.
COVERAGE  ?= 0
COVER_DIR ?= $(BUILD)/coverage
ifeq ($(COVERAGE),1)
VFLAGS += --coverage-line --coverage-user
endif

# The binaries depend on the options as well, so a change of TRACE or
# COVERAGE rebuilds them.
FLAGS_FILE := $(BUILD)/tb/vflags
$(FLAGS_FILE): FORCE
	@mkdir -p $(dir $@)
	@echo '$(VFLAGS)' | cmp -s - $@ || echo '$(VFLAGS)' > $@

FORCE:

# Runs as test:seed. Every test runs on the client build; the boot build skips the ones that
# need more than its 8 queues.
SEEDS        ?= 1 2 3 4
COMMON_RUNS  ?= park_aer:1 park_aer:2 identify_data:1 identify_data:2 msix_keep:1 model_sq_head_in_order:1 head_retire_two_sq:1 \
                head_admin_held_read:1 head_admin_held_beats:1 head_io_held_read:1 head_io_held_read:2 \
                head_retire_two_sq:2 model_msix_after_cqe:1 model_cpl_pop_link_read:1 prp_list_reuse:1 prp_list_reuse:2 \
                reset_first_cycle:1 msix_merge:1
CLIENT_RUNS  ?= smoke:1 $(foreach s,$(SEEDS),rw_multi:$(s)) wrap:1 wrap:2 dr01_shared_cq:1 \
                dr02_cq_burst:1 dr03_sq_page:1 dr04_admin_burst:1 dr05_mask:1 masked_fill:1 dr07_late_slverr:1 \
                bad_doorbell:1 local_errors:1 dr10_prp_list:1 read_errors:1 list_read_error:1 sq_wrap_fetch:1 \
                sq_wrap_fetch:2 cc_disable:1 bme_toggle:1 cq_full_isolation:1 reset_mid:1 lat_idle:1 perf_4k:1 \
                perf_small:1 $(COMMON_RUNS)
CLIENT_RUNS  += drain_enable:1 drain_enable:2 shutdown_normal:1 shutdown_abrupt:1 flr_traffic:1 bme_drain:1 \
                dr06_ftl_held:1 dr08_bme_flr:1 dr09_shutdown_aer:1 model_drain_waits_for_slots:1 \
                delete_sq_traffic:1 delete_cq:1 queue_create_delete:1 model_delete_sq_order:1 \
                model_delete_sq_aborted_transfer:1 abort:1 drain_first_cycle:1 drain_enable:3 ctl_states:1 \
                shutdown_doorbell:1 drain_doorbell:1 shutdown_unmask:1 shutdown_delete_sq:1
BOOT_RUNS    ?= smoke:1 rw_multi:3 wrap:1 dr01_shared_cq:1 dr03_sq_page:1 dr04_admin_burst:1 \
                dr05_mask:1 masked_fill:1 dr07_late_slverr:1 bad_doorbell:1 local_errors:1 dr10_prp_list:1 \
                read_errors:1 list_read_error:1 sq_wrap_fetch:1 cc_disable:1 bme_toggle:1 cq_full_isolation:1 reset_mid:1 \
                lat_idle:1 perf_4k:1 perf_small:1 $(COMMON_RUNS)
BOOT_RUNS    += drain_enable:1 drain_enable:2 shutdown_normal:1 shutdown_abrupt:1 flr_traffic:1 bme_drain:1 \
                dr06_ftl_held:1 dr08_bme_flr:1 dr09_shutdown_aer:1 model_drain_waits_for_slots:1 \
                delete_sq_traffic:1 delete_cq:1 queue_create_delete:1 model_delete_sq_order:1 \
                model_delete_sq_aborted_transfer:1 abort:1 drain_first_cycle:1 ctl_states:1 shutdown_doorbell:1 \
                drain_doorbell:1 shutdown_unmask:1 shutdown_delete_sq:1
FEATURE_RUNS := sgl_psdt:1 prp_chain_corner:1 arb_wrr:1 arb_burst:1 arb_rr:1 arb_rr:2 coal_threshold:1 coal_time:1 \
                coal_both:1 coal_cd:1 coal_admin:1 coal_shutdown:1 coal_drain:1 coal_masked_fill:1 doorbell_events:1 \
                bar_access:1 msix_function:1 event_lost:1 doorbell_pair:1 fw_access:1 write_errors:1 fw_irq:1
FAULT_RUNS   := doorbell_storm:1 doorbell_storm:2 doorbell_storm:5 doorbell_storm:7 xfer_unowned:1 xfer_unowned:2 \
                delete_sq_walk:1 delete_sq_walk:2 delete_sq_walk:3 shn_with_enable:1 shn_disabled:1
FAULT_RUNS   += doorbell_storm_tails:1 doorbell_storm_tails:2 create_cq_head_storm:1 create_cq_head_storm:2
OWNERSHIP_RUNS := cpl_open_xfer:1 cpl_open_reuse:1 cpl_open_wait:1
FTL_RULE_RUNS  := ftl_same_cycle:1 ftl_same_cycle:2 cpl_events_unread:1 admin_answer_open:1 admin_answer_open:2 \
                  admin_answer_cycles:1 admin_answer_cycles:2 admin_answer_take:1 \
                  admin_answer_take:2
FW_ACK_RUNS    := fw_ack_cycle:1 fw_ack_cycle:2
MSIX_RUNS      := msix_drain_unmask:1 msix_drain_unmask:2 msix_shutdown_function_mask:1
ABORT_RUNS     := abort_offered:1 abort_hit_once:1 abort_found_once:1 abort_limit:1 abort_answer_wait:1 \
                  abort_sqid_past:1 abort_drain:1 delete_sq_wait_all:1 delete_sq_states:1 delete_sq_admin:1 \
                  delete_cq_clear:1 abort_past_behind_full:1 abort_past_behind_full:2 delete_unfetched:1 \
                  delete_unfetched:2 delete_cq_full:1 delete_sq_abort_dnr:1 delete_sq_abort_dnr:2 \
                  abort_finish_race:1
# Exact host accesses: data reads inside their piece and the CQE address
EXACT_RUNS   := exact_prp_offset:1 exact_prp_offset:2 exact_cqe_address:1
CLIENT_RUNS  += $(EXACT_RUNS) exact_sgl_tail:1 exact_sgl_tail:2
BOOT_RUNS    += $(EXACT_RUNS)
CLIENT_RUNS  += $(FAULT_RUNS) $(OWNERSHIP_RUNS) $(FTL_RULE_RUNS) $(FW_ACK_RUNS) $(MSIX_RUNS) $(ABORT_RUNS)
BOOT_RUNS    += $(FAULT_RUNS) $(OWNERSHIP_RUNS) $(FTL_RULE_RUNS) $(FW_ACK_RUNS) $(MSIX_RUNS) $(ABORT_RUNS)
# The functions exist on the client build only.
FUNCTION_RUNS := sriov_smoke:1 sriov_smoke:2
CLIENT_RUNS  += $(FUNCTION_RUNS)
SRIOV_RUNS   := sriov_perf_4k:1 sriov_perf_small:1 sriov_latency:1 sriov_vf_flr:1 sriov_vf_flr:5 \
                sriov_vf_disable:1 sriov_vf_disable:5 sriov_vf_abrupt:1 sriov_vf_abrupt:5 sriov_errors:1 \
                sriov_fetch_drop:1 sriov_admin_reset_room:1 sriov_aer_shutdown:1 sriov_pf_hmb_drain:1 \
                sriov_event_flood:1 sriov_vector_join:1 sriov_vf_traffic_rules:1 sriov_two_drains:1 \
                fn_park_limit:1 fn_park_limit:2 fn_drain_admin:1 fn_drain_admin:2 \
                sriov_idle_vf_flr:1
CLIENT_RUNS  += $(SRIOV_RUNS)
CLIENT_RUNS  += sgl_shapes:1 sgl_shapes:2 sgl_shapes:3 sgl_errors:1 sgl_fault_codes:1 sgl_bucket_last:1 \
                sgl_walk_order:1 prp_chain_corner:2 perf_sgl:1 hmb:1 hmb_errors:1 hmb_control:1 $(FEATURE_RUNS)
BOOT_RUNS    += $(FEATURE_RUNS)
RUN_ARGS     ?= +verilator+rand+reset+2
RUN_TIMEOUT  ?= 900
GLS_TIMEOUT  ?= 3600
# Runs that fail on a design issue written up in dv/tests/cases. They still run and print FAIL.
KNOWN        ?=
# Review of the function RTL (tests_review_fn.cpp), design issues DR-V7 to DR-V12.
REVIEW_RUNS  := review_cfs_disabled:1 review_cfs_enabling:1 review_fatal_reenable:1 review_pf_flr_vf_release:1 \
                review_fatal_running:1 review_range_edges:1 review_coal_per_function:1 review_coal_shutdown_vf:1 \
                review_pf_flr_events:1 review_range_after_drain:1 review_vf_flr_pf_shutdown:1 review_fatal_shn:1
CLIENT_RUNS  += $(REVIEW_RUNS)
# Mailbox room, CSTS.CFS, Abort requests and parks at a drain (tests_admin_drain.cpp). adm_room_drain and
# admin_room_drain_parse need a VF.
ADMIN_DRAIN_RUNS := adm_room_sqe_error:1 adm_room_sqe_error:2 adm_room_release:1 admin_room_quick_enable:1 \
                    admin_room_quick_enable:2 csts_cfs_drain:1 csts_cfs_drain:2 abort_drain_stalled:1 park_release_race:1
CLIENT_RUNS  += $(ADMIN_DRAIN_RUNS) adm_room_drain:1 admin_room_drain_parse:1 admin_room_drain_parse:2 \
                park_release_spread:1
BOOT_RUNS    += $(ADMIN_DRAIN_RUNS)

CLIENT_BIN := $(BUILD)/tb/Vtb_top
BOOT_BIN   := $(BUILD)/tb_boot/Vtb_top

# Per-job wall and processor time, when TIME_LOG names a file
TIMED = $(if $(TIME_LOG),/usr/bin/time -a -o $(TIME_LOG) -f "$(1) %e %U %S")

.PHONY: all test run-one build unit perf perf-one gls clean FORCE

all: test

build: $(CLIENT_BIN) $(BOOT_BIN)

# Compiler output goes to build.log, and its end is shown if the build fails.
# make mutants builds the same binary, so a lock keeps two builds of one
# folder apart, and the second finds it up to date. tb_top.sv is named from
# the root, so a copy of the tree generates the same C++ and ccache can serve
# it.
$(CLIENT_BIN): $(addprefix $(TB)/,$(SOURCES)) $(HEADERS) $(RTL) $(FLAGS_FILE)
	@mkdir -p $(BUILD)/tb
	@echo "building the client testbench"
	@cd $(ROOT) && flock $(BUILD)/tb.lock $(call TIMED,build tb/client) $(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/tb \
	  -f rtl/sx_nvme_client.f dv/tb/tb_top.sv $(addprefix $(TB)/,$(SOURCES)) -o Vtb_top > $(BUILD)/tb/build.log 2>&1 || \
	  (tail -40 $(BUILD)/tb/build.log; false)

$(BOOT_BIN): $(addprefix $(TB)/,$(SOURCES)) $(HEADERS) $(RTL) $(FLAGS_FILE)
	@mkdir -p $(BUILD)/tb_boot
	@echo "building the boot testbench"
	@cd $(ROOT) && flock $(BUILD)/tb_boot.lock $(call TIMED,build tb/boot) $(VERILATOR) $(VFLAGS) -Mdir $(BUILD)/tb_boot \
	  -f rtl/sx_nvme_boot.f dv/tb/tb_top.sv $(addprefix $(TB)/,$(SOURCES)) -o Vtb_top > $(BUILD)/tb_boot/build.log 2>&1 || \
	  (tail -40 $(BUILD)/tb_boot/build.log; false)

$(BUILD)/tb/unit/unit_test: $(TB)/unit_test.cpp $(TB)/host_mem.cpp $(TB)/ref_model.cpp $(TB)/host_driver.cpp \
                            $(TB)/tb_types.cpp $(HEADERS)
	@mkdir -p $(dir $@)
	@$(CXX) -std=c++17 -O1 -Wall -I$(TB) -o $@ $(filter %.cpp,$^)

unit: $(BUILD)/tb/unit/unit_test
	@$<

# Each run prints PASS or FAIL with its name and seed. A listed known issue does not fail the target.
# Runs go JOBS at a time, each into a status file of its own, and are reported in list order.
JOBS       ?= 2
BUILD_JOBS ?= 2
STATUS     := $(BUILD)/tb/status

# Runs of half a minute or more start first, so that none is left to finish
# alone at the end
LONG_RUNS := client:sgl_shapes:3 client:sgl_shapes:1 client:sgl_shapes:2 client:perf_4k:1 client:perf_sgl:1 \
             boot:perf_4k:1 client:sgl_walk_order:1 client:sgl_errors:1 client:doorbell_storm:7 \
             client:doorbell_storm:1 client:doorbell_storm:5 client:doorbell_storm:2 client:sriov_perf_4k:1 \
             client:sriov_latency:1
ALL_RUNS  = $(addprefix client:,$(CLIENT_RUNS)) $(addprefix boot:,$(BOOT_RUNS))
RUN_ORDER = $(filter $(ALL_RUNS),$(LONG_RUNS)) $(filter-out $(LONG_RUNS),$(ALL_RUNS))

test:
	@$(MAKE) --no-print-directory -j$(BUILD_JOBS) build $(BUILD)/tb/unit/unit_test
	@$(BUILD)/tb/unit/unit_test
	@mkdir -p $(BUILD)/tb/logs $(BUILD)/tb_boot/logs $(STATUS) $(COVER_DIR)
	@rm -f $(STATUS)/*
	@printf '%s\n' $(RUN_ORDER) | xargs -P $(JOBS) -I{} $(MAKE) -s --no-print-directory run-one RUN={}
	@pass=0; fail=0; known=0; \
	for run in $(addprefix client:,$(CLIENT_RUNS)) $(addprefix boot:,$(BOOT_RUNS)); do \
	  file=$(STATUS)/$$(echo $$run | tr : .); \
	  if [ -s $$file ]; then cat $$file; else echo "FAIL $$run (no result)"; fi; \
	  case $$(head -1 $$file 2> /dev/null) in \
	    *"known issue)") known=$$((known + 1));; \
	    PASS*) pass=$$((pass + 1));; \
	    *) fail=$$((fail + 1));; \
	  esac; \
	done; \
	echo "tb: $$known runs failed on known issues"; \
	echo "tb: $$pass passed, $$fail failed"; \
	[ $$fail -eq 0 ]

# One run, RUN=build:test:seed
run-one:
	@build=$$(echo $(RUN) | cut -d: -f1); name=$$(echo $(RUN) | cut -d: -f2); seed=$$(echo $(RUN) | cut -d: -f3); \
	if [ $$build = client ]; then bin=$(CLIENT_BIN); logs=$(BUILD)/tb/logs; \
	else bin=$(BOOT_BIN); logs=$(BUILD)/tb_boot/logs; fi; \
	log=$$logs/$$name.$$seed.log; label="$$name $$seed ($$build"; \
	out=$(STATUS)/$$build.$$name.$$seed.tmp; data=$(COVER_DIR)/$$build.$$name.$$seed.dat; rm -f $$data; \
	if $(ROOT)/scripts/slot $(call TIMED,run $$build/$$name.$$seed) timeout $(RUN_TIMEOUT) $$bin +test=$$name +seed=$$seed $(RUN_ARGS) +verilator+coverage+file+$$data > $$log 2>&1 && \
	  grep -q "^PASS $$name $$seed$$" $$log && { [ $(COVERAGE) != 1 ] || [ -s $$data ]; }; then \
	  echo "PASS $$label)" > $$out; \
	else \
	  case " $(KNOWN) " in *" $(RUN) "*) \
	    echo "FAIL $$label, known issue)" > $$out;; \
	  *) echo "FAIL $$label)" > $$out; grep -m 5 "ERROR" $$log | sed 's/^/    /' >> $$out;; \
	  esac; \
	fi; \
	grep "^MEASURE" $$log | sed "s/^/    $$build /" >> $$out; \
	mv $$out $${out%.tmp}

# The use-case throughput figures over 20,000 commands per direction. Too long for CI. A run fails on a missed
# target, and here also when it prints no PASS line or no figure.
PERF_COUNT ?= 20000
PERF_RUNS  := client:perf_4k client:perf_sgl boot:perf_4k client:sriov_perf_4k
PERF_JOBS  ?= 3

perf:
	@$(MAKE) --no-print-directory -j$(BUILD_JOBS) build
	@mkdir -p $(BUILD)/tb/logs $(BUILD)/tb_boot/logs $(STATUS)
	@rm -f $(STATUS)/perf.*
	@printf '%s\n' $(PERF_RUNS) | xargs -P $(PERF_JOBS) -I{} $(MAKE) -s --no-print-directory perf-one RUN={}
	@status=0; \
	for run in $(PERF_RUNS); do \
	  file=$(STATUS)/perf.$$(echo $$run | tr : .); \
	  if [ -s $$file ]; then cat $$file; else echo "FAIL $$run (no result)"; fi; \
	  case $$(head -1 $$file 2> /dev/null) in PASS*) ;; *) status=1;; esac; \
	done; \
	exit $$status

# One use-case run, RUN=build:test
perf-one:
	@build=$$(echo $(RUN) | cut -d: -f1); test=$$(echo $(RUN) | cut -d: -f2); \
	if [ $$build = client ]; then bin=$(CLIENT_BIN); logs=$(BUILD)/tb/logs; \
	else bin=$(BOOT_BIN); logs=$(BUILD)/tb_boot/logs; fi; \
	log=$$logs/$$test.$(PERF_COUNT).log; out=$(STATUS)/perf.$$build.$$test; start=$$(date +%s); \
	$$bin +test=$$test +seed=1 +count=$(PERF_COUNT) $(RUN_ARGS) > $$log 2>&1; \
	if grep -q "^PASS $$test 1$$" $$log && grep -q "^MEASURE" $$log; then result=PASS; \
	else result=FAIL; fi; \
	echo "$$result $$test ($$build, $$(( $$(date +%s) - start )) s)" > $$out.tmp; \
	grep "^MEASURE" $$log | sed "s/^/    $$build /" >> $$out.tmp; \
	[ $$result = PASS ] || grep -m 5 "ERROR" $$log | sed 's/^/    /' >> $$out.tmp; \
	mv $$out.tmp $$out

# GATE LEVEL
# The netlist of make synth for GLS_BUILD runs GLS_RUN in Verilator and then
# starts from X in Icarus for the reset check of gls_xcheck.sv. Icarus takes
# the platform's cell models. Verilator gets each cell from its Liberty
# function, flattened into the units by Yosys, because the platform's models
# of a whole build take it hours to compile. gls_idle.sv also goes through
# Yosys, because Icarus cannot read sx_pkg. Both use the macro models of
# dv/unit/ram.
GLS_BUILD    ?= client
GLS_NETLIST  ?= $(BUILD)/orfs/results/asap7/sx_nvme_$(GLS_BUILD)/base/1_2_yosys.v
GLS_DIR      := $(BUILD)/gls_$(GLS_BUILD)
GLS_RUN      ?= $(if $(filter boot,$(GLS_BUILD)),rw_multi:3,rw_multi:1)
GLS_BOOT     := $(filter boot,$(GLS_BUILD))
PLATFORM_DIR := $(FLOW_HOME)/platforms/asap7
CELL_MODELS  := $(wildcard $(PLATFORM_DIR)/verilog/stdcell/*_RVT_*.v) $(PLATFORM_DIR)/verilog/stdcell/empty.v
CELL_LIBS    := $(foreach family,AO INVBUF OA SIMPLE SEQ,$(wildcard $(PLATFORM_DIR)/lib/NLDM/asap7sc7p5t_$(family)_RVT_TT_*))
MACRO_MODELS := $(wildcard $(ROOT)/dv/unit/ram/fake*.sv) $(ROOT)/dv/unit/ram/tb_macro_1p.sv \
                $(ROOT)/dv/unit/ram/tb_macro_1r1w.sv
GLS_VFLAGS   := $(VFLAGS) -Wno-TIMESCALEMOD -MAKEFLAGS "OPT_FAST=-O1 OPT_SLOW=-O1"

GLS_CELLS_SCRIPT = $(foreach lib,$(CELL_LIBS),read_liberty -ignore_miss_func $(lib);) \
  read_verilog -lib $(ROOT)/syn/macros_bb.v; read_verilog $(GLS_NETLIST); hierarchy -top sx_nvme; \
  flatten; select -assert-none t:*_ASAP7_*; opt_clean; write_verilog -noattr $@
GLS_IDLE_SCRIPT = read_verilog -lib $(GLS_NETLIST); \
  read_slang $(if $(GLS_BOOT),-D SX_BOOT) $(ROOT)/rtl/sx_pkg.sv $(TB)/gls_idle.sv --top gls_idle; \
  hierarchy -top gls_idle; proc; opt_clean; write_verilog -noattr $@

$(GLS_NETLIST):
	@echo "no netlist $@, run make synth BUILD=$(GLS_BUILD)"; false

$(GLS_DIR)/netlist_cells.v: $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)
	@test -n "$(CELL_LIBS)" || { echo "FLOW_HOME must point at the OpenROAD flow scripts"; false; }
	@yosys -q -l $(GLS_DIR)/netlist_cells.log -p '$(GLS_CELLS_SCRIPT)'

$(GLS_DIR)/Vtb_top: $(addprefix $(TB)/,$(SOURCES)) $(HEADERS) $(TB)/tb_top.sv $(ROOT)/rtl/sx_pkg.sv \
                    $(GLS_DIR)/netlist_cells.v $(MACRO_MODELS)
	@echo "building the $(GLS_BUILD) gate-level testbench"
	@cd $(ROOT) && $(VERILATOR) $(GLS_VFLAGS) $(if $(GLS_BOOT),+define+SX_BOOT) -Mdir $(GLS_DIR) rtl/sx_pkg.sv \
	  $(TB)/tb_top.sv $(GLS_DIR)/netlist_cells.v $(MACRO_MODELS) $(addprefix $(TB)/,$(SOURCES)) -o Vtb_top \
	  > $(GLS_DIR)/build.log 2>&1 || (tail -40 $(GLS_DIR)/build.log; false)

$(GLS_DIR)/gls_idle.v: $(TB)/gls_idle.sv $(ROOT)/rtl/sx_pkg.sv $(GLS_NETLIST)
	@mkdir -p $(GLS_DIR)
	@yosys -q -l $(GLS_DIR)/gls_idle.log -p '$(GLS_IDLE_SCRIPT)'

$(GLS_DIR)/xcheck.vvp: $(TB)/gls_xcheck.sv $(GLS_DIR)/gls_idle.v $(GLS_NETLIST) $(MACRO_MODELS)
	@test -f $(PLATFORM_DIR)/verilog/stdcell/empty.v || { echo "FLOW_HOME must point at the OpenROAD flow scripts"; false; }
	@iverilog -g2012 -s gls_xcheck -o $@ $(TB)/gls_xcheck.sv $(GLS_DIR)/gls_idle.v $(GLS_NETLIST) $(CELL_MODELS) \
	  $(MACRO_MODELS) > $(GLS_DIR)/xcheck_build.log 2>&1 || (tail -20 $(GLS_DIR)/xcheck_build.log; false)

# Prints PASS or FAIL for each of the two runs and fails if either fails
gls: $(GLS_DIR)/Vtb_top $(GLS_DIR)/xcheck.vvp
	@name=$$(echo $(GLS_RUN) | cut -d: -f1); seed=$$(echo $(GLS_RUN) | cut -d: -f2); \
	log=$(GLS_DIR)/$$name.$$seed.log; status=0; \
	if timeout $(GLS_TIMEOUT) $(GLS_DIR)/Vtb_top +test=$$name +seed=$$seed $(RUN_ARGS) > $$log 2>&1 && \
	  grep -q "^PASS $$name $$seed$$" $$log; then echo "PASS $$name $$seed ($(GLS_BUILD) netlist)"; \
	else echo "FAIL $$name $$seed ($(GLS_BUILD) netlist), see $$log"; grep -m 5 ERROR $$log; status=1; fi; \
	timeout $(GLS_TIMEOUT) vvp -n $(GLS_DIR)/xcheck.vvp > $(GLS_DIR)/xcheck.log 2>&1; \
	if grep -q "^PASS gls_xcheck" $(GLS_DIR)/xcheck.log; then echo "PASS gls_xcheck ($(GLS_BUILD) netlist)"; \
	else echo "FAIL gls_xcheck ($(GLS_BUILD) netlist), see $(GLS_DIR)/xcheck.log"; grep -m 5 ERROR $(GLS_DIR)/xcheck.log; \
	  status=1; fi; \
	exit $$status

clean:
	rm -rf $(BUILD)/tb $(BUILD)/tb_boot $(BUILD)/gls_client $(BUILD)/gls_boot
