.PHONY: formal

FORMAL_JOBS := agc_lock fsm_loss

formal:
	@mkdir -p build/formal
	@for job in $(FORMAL_JOBS); do \
	  (cd dv/formal && sby -f -d $(ROOT)/build/formal/$$job $$job.sby >/dev/null) ; \
	  status=$$(cat build/formal/$$job/status 2>/dev/null | cut -d' ' -f1); \
	  echo "formal $$job: $${status:-ERROR}"; \
	  [ "$$status" = "PASS" ] || exit 1; \
	done
