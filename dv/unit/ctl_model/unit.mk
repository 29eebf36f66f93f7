# Control-path units against the event-exact C++ model.

ROOT ?= $(CURDIR)
CTLM_BUILD := $(ROOT)/build/unit-ctl_model
CTLM_DIR := $(ROOT)/dv/unit/ctl_model
CTLM_MODEL_DIR := $(ROOT)/dv/model/ctl
CTLM_MODEL := $(wildcard $(CTLM_MODEL_DIR)/*.cpp)
CTLM_DEPS := $(CTLM_MODEL) $(CTLM_MODEL_DIR)/gdf_ctl_model.h $(CTLM_DIR)/tb_common.h $(CTLM_DIR)/det_traffic.h \
  $(wildcard $(ROOT)/rtl/include/*.vh)

# The bound checkers sample rst_n in disable iff, which Verilator reports as
# SYNCASYNCNET on the reset port.
CTLM_VFLAGS := --cc --exe --build -j 2 --assert -Wno-fatal -Wno-SYNCASYNCNET \
  -I$(ROOT)/rtl/include -MAKEFLAGS "OPT_FAST=-O2" \
  -CFLAGS "-std=c++17 -O2 -I$(CTLM_MODEL_DIR) -I$(CTLM_DIR)"

CTLM_UNITS := evt cca gcl fsm ofd dss

define CTLM_RULE
$(CTLM_BUILD)/$(1)/Vgdf_$(1): $(wildcard $(ROOT)/rtl/gdf_$(1)*.v) $(CTLM_DIR)/tb_$(1).cpp $(CTLM_DEPS) \
    $(wildcard $(ROOT)/dv/sva/gdf_$(1)_sva.sv)
	mkdir -p $(CTLM_BUILD)/$(1)
	verilator $(CTLM_VFLAGS) --top-module gdf_$(1) -y $(ROOT)/rtl -Mdir $(CTLM_BUILD)/$(1) \
	  $(ROOT)/rtl/gdf_$(1).v $(wildcard $(ROOT)/dv/sva/gdf_$(1)_sva.sv) \
	  $(CTLM_DIR)/tb_$(1).cpp $(CTLM_MODEL) -o Vgdf_$(1) >$(CTLM_BUILD)/$(1)/build.log 2>&1 \
	  || { tail -30 $(CTLM_BUILD)/$(1)/build.log; exit 1; }

.PHONY: unit-ctl_model-$(1)
unit-ctl_model-$(1): $(CTLM_BUILD)/$(1)/Vgdf_$(1)
endef

$(foreach u,$(CTLM_UNITS),$(eval $(call CTLM_RULE,$(u))))

# One-chain build of the units that take NUM_CHAINS.
CTLM_UNITS_1 := evt gcl ofd dss

define CTLM_RULE_1
$(CTLM_BUILD)/$(1)_1/Vgdf_$(1): $(wildcard $(ROOT)/rtl/gdf_$(1)*.v) $(CTLM_DIR)/tb_$(1).cpp $(CTLM_DEPS) \
    $(wildcard $(ROOT)/dv/sva/gdf_$(1)_sva.sv)
	mkdir -p $(CTLM_BUILD)/$(1)_1
	verilator $(CTLM_VFLAGS) -GNUM_CHAINS=1 -CFLAGS -DCTLM_CHAINS=1 --top-module gdf_$(1) -y $(ROOT)/rtl \
	  -Mdir $(CTLM_BUILD)/$(1)_1 $(ROOT)/rtl/gdf_$(1).v $(wildcard $(ROOT)/dv/sva/gdf_$(1)_sva.sv) \
	  $(CTLM_DIR)/tb_$(1).cpp $(CTLM_MODEL) -o Vgdf_$(1) >$(CTLM_BUILD)/$(1)_1/build.log 2>&1 \
	  || { tail -30 $(CTLM_BUILD)/$(1)_1/build.log; exit 1; }

.PHONY: unit-ctl_model-$(1)_1
unit-ctl_model-$(1)_1: $(CTLM_BUILD)/$(1)_1/Vgdf_$(1)
endef

$(foreach u,$(CTLM_UNITS_1),$(eval $(call CTLM_RULE_1,$(u))))

.PHONY: unit-ctl_model
unit-ctl_model: $(addprefix unit-ctl_model-,$(CTLM_UNITS)) $(addprefix unit-ctl_model-,$(addsuffix _1,$(CTLM_UNITS_1)))
