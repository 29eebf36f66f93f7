.PHONY: formal formal-faults

FORMAL_JOBS := agc_lock fsm_loss chz_fifo chz_fifo16 chz_out chz_evq csr_swap fsm_pair swap_idle evq_bound
FORMAL_TOOLS := sby yosys yosys-abc yosys-smtbmc yices-smt2
FORMAL_TIMEOUT ?= 900
# Jobs listed as known failures (formal-<job>) are reported but do not fail the target.
FORMAL_KNOWN = $(shell sed -n 's/^formal-\([A-Za-z0-9_]*\)[[:space:]].*/\1/p' $(ROOT)/dv/known_failures.txt 2>/dev/null)

# One job. The last line names the job, as the test runner expects.
formal-%:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool >/dev/null || { echo "missing tool: $$tool"; echo "FAIL formal-$*"; exit 1; }; \
	done
	@test -f $(ROOT)/dv/formal/$*.sby || { echo "no such proof: dv/formal/$*.sby"; echo "FAIL formal-$*"; exit 1; }
	@mkdir -p $(ROOT)/build/formal
	@rm -rf $(ROOT)/build/formal/$*
	@cd $(ROOT)/dv/formal && TMPDIR=/tmp timeout $(FORMAL_TIMEOUT) \
	  sby -f -d $(ROOT)/build/formal/$* $*.sby >$(ROOT)/build/formal/$*.log 2>&1; \
	status=$$(cut -d' ' -f1 $(ROOT)/build/formal/$*/status 2>/dev/null); \
	grep -E "summary: (failed assertion|engine_|Elapsed clock)" $(ROOT)/build/formal/$*.log | sed 's/^SBY [0-9:]* //'; \
	if [ "$$status" = "PASS" ]; then echo "PASS formal-$*"; \
	else echo "FAIL formal-$*: $${status:-no status, see build/formal/$*.log}"; exit 1; fi

# Every job, each reported on its own line.
formal:
	@failed=0; \
	for job in $(FORMAL_JOBS); do \
	  if $(MAKE) -s --no-print-directory formal-$$job >/dev/null 2>&1; then echo "PASS   formal-$$job"; \
	  elif echo " $(FORMAL_KNOWN) " | grep -q " $$job "; then echo "KNOWN  formal-$$job"; \
	  else echo "FAIL   formal-$$job (build/formal/$$job.log)"; failed=1; fi; \
	done; \
	[ $$failed = 0 ] && echo "PASS formal" || { echo "FAIL formal"; exit 1; }

# Deliberate test faults, each applied to a copy of the tree. Not part of CI.
formal-faults:
	python3 $(ROOT)/dv/formal/run_faults.py
