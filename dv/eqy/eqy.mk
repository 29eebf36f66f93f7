.PHONY: eqy

EQY_PROOFS := $(patsubst $(ROOT)/dv/eqy/%.eqy,%,$(sort $(wildcard $(ROOT)/dv/eqy/*.eqy)))

# One proof against the RTL of EQY_BASE. The last line names the proof.
eqy-%:
	@mkdir -p $(ROOT)/build/eqy
	@cd $(ROOT) && dv/eqy/run_eqy.sh $*

# Every proof, one after another.
eqy:
	@failed=0; \
	for proof in $(EQY_PROOFS); do \
	  $(MAKE) -s --no-print-directory eqy-$$proof || failed=1; \
	done; \
	[ $$failed = 0 ] && echo "PASS eqy" || { echo "FAIL eqy"; exit 1; }
