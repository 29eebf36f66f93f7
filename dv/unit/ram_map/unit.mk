# Macro mapping of the RAM wrappers against the behavioural model, in Icarus.

ROOT ?= $(CURDIR)
RAM_MAP_BUILD := $(ROOT)/build/unit-ram_map
RAM_MAP_TB := $(ROOT)/dv/unit/ram_map/tb_ram_map.v
RAM_MAP_RTL := $(ROOT)/rtl/gdf_ram_1r1w.v
RAM_MAP_MODELS := $(wildcard $(ROOT)/syn/models/*.v)

# SHAPES
# Kind, depth, width and address width: every pair that the four-chain and the
# one-chain builds instantiate, plus one shape on the 32-word tile.
RAM_MAP_SHAPES := \
  1r1w_1198_41_11 1r1w_1198_11_11 1r1w_128_12_7 1r1w_128_32_7 1r1w_128_84_7 \
  1r1w_186_128_8 1r1w_186_32_8 1r1w_487_128_9 1r1w_487_32_9 1r1w_512_22_9 \
  1r1w_512_32_9 1r1w_63_128_6 1r1w_20_60_5

ram_map_params = -Ptb_ram_map.DEPTH=$(word 2,$(subst _, ,$(1))) \
  -Ptb_ram_map.WIDTH=$(word 3,$(subst _, ,$(1))) \
  -Ptb_ram_map.ADDR_W=$(word 4,$(subst _, ,$(1)))

.PHONY: unit-ram_map

unit-ram_map: $(foreach shape,$(RAM_MAP_SHAPES),$(RAM_MAP_BUILD)/$(shape)_macro.vvp $(RAM_MAP_BUILD)/$(shape)_model.vvp)

$(RAM_MAP_BUILD)/%_macro.vvp: $(RAM_MAP_TB) $(RAM_MAP_RTL) $(RAM_MAP_MODELS)
	mkdir -p $(RAM_MAP_BUILD)
	iverilog -g2005 -DGDF_SYNTH_MACROS -s tb_ram_map $(call ram_map_params,$*) -o $@ \
	  $(RAM_MAP_TB) $(RAM_MAP_RTL) $(RAM_MAP_MODELS)

$(RAM_MAP_BUILD)/%_model.vvp: $(RAM_MAP_TB) $(RAM_MAP_RTL)
	mkdir -p $(RAM_MAP_BUILD)
	iverilog -g2005 -s tb_ram_map $(call ram_map_params,$*) -o $@ $(RAM_MAP_TB) $(RAM_MAP_RTL)
