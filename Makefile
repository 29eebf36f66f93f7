ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST))))
export ROOT

JOBS ?= $(shell nproc)
TOP := gdf_top
RTL_F := rtl/gdf.f
BUILDS := 4 1
.DEFAULT_GOAL := all

# COMPILER CACHE
# Every Verilator build compiles through ccache where it is installed. The
# base directory makes the -I paths of a mutant copy hash like those of the
# tree, so a copy takes its testbench and runtime objects from the cache.
ifneq ($(shell command -v ccache 2>/dev/null),)
export OBJCACHE ?= ccache
export CCACHE_BASEDIR ?= $(ROOT)
export CCACHE_DIR ?= $(ROOT)/build/ccache
endif

include $(wildcard dv/unit/*/unit.mk)
-include dv/tb/tb.mk
-include dv/formal/formal.mk
-include dv/eqy/eqy.mk
-include dv/coverage/coverage.mk

UNIT_TARGETS := $(patsubst dv/unit/%/unit.mk,unit-%,$(wildcard dv/unit/*/unit.mk))

.PHONY: all ci lint format elab test build-tests mutants clean

all: lint elab test

include syn/syn.mk

# LINT
lint:
	@for chains in $(BUILDS); do \
	  echo "lint: verilator -Wall, NUM_CHAINS=$$chains"; \
	  verilator --lint-only -Wall -Irtl/include -f $(RTL_F) --top-module $(TOP) -GNUM_CHAINS=$$chains || exit 1; \
	  echo "lint: slang, NUM_CHAINS=$$chains"; \
	  slang --quiet -Irtl/include -f $(RTL_F) --top $(TOP) -G NUM_CHAINS=$$chains \
	    -Wextra -Werror || exit 1; \
	done
	@$(MAKE) -s --no-print-directory format
	@echo "lint: clean"

# FORMAT
# Every file below must be exactly as verible-verilog-format writes it.
FORMAT_FILES = $(sort $(wildcard rtl/*.v syn/units/*.v dv/sva/*.sv))

format:
	@command -v verible-verilog-format >/dev/null || { echo "missing tool: verible-verilog-format"; echo "FAIL format"; exit 1; }
	@bad=0; for file in $(FORMAT_FILES); do \
	  verible-verilog-format --verify $$file >/dev/null 2>&1 || { echo "format: $$file differs"; bad=1; }; \
	done; \
	if [ $$bad = 0 ]; then echo "format: clean, $(words $(FORMAT_FILES)) files"; else echo "FAIL format"; exit 1; fi

# ELABORATION
elab:
	@mkdir -p build/elab
	@for chains in $(BUILDS); do \
	  echo "elab: yosys read_slang, NUM_CHAINS=$$chains"; \
	  TMPDIR=/tmp yosys -q -l build/elab/elab_$$chains.log \
	    -p "read_slang -Irtl/include -f $(RTL_F) --top $(TOP) -G NUM_CHAINS=$$chains; script syn/elab.ys" \
	    >/dev/null || { tail -30 build/elab/elab_$$chains.log; exit 1; }; \
	done
	@echo "elab: clean"

# TESTS
build-tests: $(UNIT_TARGETS) tb-top

test: build-tests
	python3 dv/scripts/run_tests.py --jobs $(JOBS) $(TEST_LISTS)

TEST_LISTS = $(sort $(wildcard dv/unit/*/tests.list)) $(sort $(wildcard dv/tb/*.list))

ci:
	@python3 dv/scripts/run_tests.py --jobs $(JOBS) --log-dir build/logs/ci --first dv/ci_checks.list \
	  --first-timeout 7200 --reuse build/coverage/run.txt $(TEST_LISTS) dv/mutants/tests.list

mutants:
	python3 dv/scripts/run_tests.py --jobs $(JOBS) --log-dir build/logs/mutants dv/mutants/tests.list

clean:
	rm -rf build
