# Runs every proof task with SymbiYosys from this folder, JOBS at a time. A
# run listed in KNOWN_ISSUES is reported as XFAIL and does not fail the
# target, and its reason is given in doc/formal.rst.

BUILD ?= ../../build/formal
JOBS ?= 2
RUNS := sqf_slots:prove sqf_slots:bmc sqf_slots:cover sqf_drain:prove sqf_drain:bmc sqf_drain:cover \
  cpl_once:prove cpl_once:cqe cpl_once:cover
KNOWN_ISSUES :=

export TMPDIR := /tmp

# Per-job wall and processor time, when TIME_LOG names a file
TIMED = $(if $(TIME_LOG),/usr/bin/time -a -o $(TIME_LOG) -f "$(1) %e %U %S")

.PHONY: all clean

# Each run writes one status line to its own file, and the summary reads
# them all, so a run that dies without a line counts as failed.
all:
	@mkdir -p $(BUILD)
	@rm -f $(BUILD)/*.status
	@printf '%s\n' $(RUNS) | xargs -P $(JOBS) -I{} $(MAKE) -s --no-print-directory run RUN={}
	@failed=0; passed=0; \
	for run in $(RUNS); do \
	  file=$(BUILD)/$$(echo $$run | tr : _).status; \
	  if [ -s $$file ]; then line=$$(cat $$file); else line="FAIL $$run no result"; fi; \
	  echo "$$line"; \
	  case $$line in FAIL*) failed=$$((failed + 1));; PASS*) passed=$$((passed + 1));; esac; \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

run:
	@file=$${RUN%%:*}; task=$${RUN##*:}; dir=$(BUILD)/$${file}_$$task; \
	rm -rf $$dir; \
	start=$$(date +%s); \
	../../scripts/slot $(call TIMED,formal $(RUN)) sby -f $$file.sby -d $$dir $$task > $$dir.log 2>&1; \
	rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	status=FAIL; \
	if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$dir.log; then status=PASS; fi; \
	case " $(KNOWN_ISSUES) " in \
	  *" $(RUN) "*) [ $$status = FAIL ] && status=XFAIL || status=XPASS ;; \
	esac; \
	echo "$$status $(RUN) $${seconds}s" > $$dir.status

clean:
	rm -rf $(BUILD)
