.PHONY: tb-top top-lock-full top-lock-full-40 top-lock-full-80 top-lock-full-160 top-detect-full top-rate

TB_TOP_BUILD := $(ROOT)/build/tb-top
TB_TOP_BIN   := $(TB_TOP_BUILD)/Vgdf_top
TB_TOP_SRC   := $(wildcard $(ROOT)/dv/tb/*.cpp) $(wildcard $(ROOT)/dv/model/*.cpp) \
                $(wildcard $(ROOT)/dv/model/ctl/*.cpp)
TB_TOP_HDR   := $(wildcard $(ROOT)/dv/tb/*.h) $(wildcard $(ROOT)/dv/model/*.h) \
                $(wildcard $(ROOT)/dv/model/ctl/*.h)
TB_TOP_SVA   ?= $(wildcard $(ROOT)/dv/sva/*.sv)
TB_TOP_RTL   := $(shell sed -n 's|^rtl/|$(ROOT)/rtl/|p' $(ROOT)/rtl/gdf.f)
TB_TOP_FLAGS := --cc --exe --build --assert -O2 -Wno-fatal -Wno-lint -Wno-style \
                -j 2 --top-module gdf_top -I$(ROOT)/rtl/include -I$(ROOT)/dv/sva \
                -CFLAGS "-std=c++17 -O2 -I$(ROOT)/dv/tb -I$(ROOT)/dv/model" \
                -MAKEFLAGS "OPT_FAST=-O2 OPT_SLOW=-O1"

tb-top: $(TB_TOP_BIN)

$(TB_TOP_BIN): $(TB_TOP_RTL) $(TB_TOP_SVA) $(TB_TOP_SRC) $(TB_TOP_HDR) $(ROOT)/rtl/gdf.f
	mkdir -p $(TB_TOP_BUILD)
	verilator $(TB_TOP_FLAGS) --Mdir $(TB_TOP_BUILD)/obj -o $@ \
	  $(filter %.v,$(TB_TOP_RTL)) $(TB_TOP_SVA) $(TB_TOP_SRC)

# Full acceptance runs, outside CI. LOCK_SEED picks another fixed seed set
# (shard k runs seed LOCK_SEED + k), LOCK_JOBS caps the shards run at once and
# LOCK_ARGS adds test options (--scoreboard=0 for the design alone).
LOCK_SEED ?= 1000
LOCK_JOBS ?= 8
LOCK_ARGS ?=

top-lock-full: tb-top
	python3 $(ROOT)/dv/scripts/shard.py --name top-lock-full --shards 8 --jobs $(LOCK_JOBS) --bin $(TB_TOP_BIN) \
	  --test lock --seed $(LOCK_SEED) -- --packets 1000 $(LOCK_ARGS)

# the same at 40, 80 and 160 MHz, primary and PPDU width drawn per packet
top-lock-full-40: LOCK_BW := 1
top-lock-full-80: LOCK_BW := 2
top-lock-full-160: LOCK_BW := 3
top-lock-full-40 top-lock-full-80 top-lock-full-160: tb-top
	python3 $(ROOT)/dv/scripts/shard.py --name $@ --shards 8 --jobs $(LOCK_JOBS) --bin $(TB_TOP_BIN) \
	  --test lock --seed $(LOCK_SEED) -- --packets 1000 --bw=$(LOCK_BW) $(LOCK_ARGS)

top-detect-full: tb-top
	python3 $(ROOT)/dv/scripts/shard.py --name top-detect-full --shards 8 --bin $(TB_TOP_BIN) \
	  --test detect --seed 2000 -- --packets 1000

# Rate with the scoreboard, as every test runs, and of the design alone
top-rate: tb-top
	$(TB_TOP_BIN) --test rate --name top-rate
	$(TB_TOP_BIN) --test rate --name top-rate-bare --scoreboard=0

-include $(ROOT)/dv/tb/sweep.mk
