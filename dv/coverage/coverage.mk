.PHONY: coverage coverage-report

COV_JOBS ?= $(JOBS)
COV_LINE_TARGET := 90
COV_BRANCH_TARGET := 90
COV_ARGS := --line-target $(COV_LINE_TARGET) --branch-target $(COV_BRANCH_TARGET)

coverage:
	python3 dv/coverage/run_coverage.py --jobs $(COV_JOBS) $(COV_ARGS)

# figures again from the data of the last run, with the current exclusions
coverage-report:
	python3 dv/coverage/run_coverage.py --skip-run $(COV_ARGS)
