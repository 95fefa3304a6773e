# Runs every proof task with SymbiYosys from this folder. A run listed in
# KNOWN_ISSUES is reported as XFAIL and does not fail the target, and its
# reason is given in doc/formal.rst.

BUILD ?= ../../build/formal
RUNS := sqf_slots:prove sqf_slots:bmc sqf_slots:cover \
  cpl_once:order cpl_once:cqe cpl_once:cover
KNOWN_ISSUES := sqf_slots:prove cpl_once:cover

export TMPDIR := /tmp

.PHONY: all clean

all:
	@mkdir -p $(BUILD)
	@failed=0; passed=0; \
	for run in $(RUNS); do \
	  file=$${run%%:*}; task=$${run##*:}; dir=$(BUILD)/$${file}_$$task; \
	  rm -rf $$dir; \
	  start=$$(date +%s); \
	  sby -f $$file.sby -d $$dir $$task > $$dir.log 2>&1; \
	  rc=$$?; seconds=$$(( $$(date +%s) - start )); \
	  status=FAIL; \
	  if [ $$rc -eq 0 ] && grep -q 'DONE (PASS' $$dir.log; then status=PASS; fi; \
	  case " $(KNOWN_ISSUES) " in \
	    *" $$run "*) [ $$status = FAIL ] && status=XFAIL || status=XPASS ;; \
	  esac; \
	  echo "$$status $$run $${seconds}s"; \
	  [ $$status = FAIL ] && failed=$$((failed + 1)); \
	  [ $$status = PASS ] && passed=$$((passed + 1)); \
	done; \
	echo "$$passed passed, $$failed failed"; \
	[ $$failed -eq 0 ]

clean:
	rm -rf $(BUILD)
