GDF_ROOT := $(abspath $(dir $(lastword $(MAKEFILE_LIST)))/..)

# DESIGN
NUM_CHAINS ?= 4
SYN_UNIT ?= gdf_top

export PLATFORM = asap7
export DESIGN_NAME = $(SYN_UNIT)
export DESIGN_NICKNAME = gdf
export FLOW_VARIANT ?= $(SYN_UNIT)_c$(NUM_CHAINS)

GDF_FILE_LIST := $(shell cat $(GDF_ROOT)/rtl/gdf.f)
# A layout unit of syn/units holds one instance of a design module with the
# parameters of the one-chain build, for a module whose defaults are not those.
export VERILOG_FILES = $(addprefix $(GDF_ROOT)/,$(filter-out +%,$(GDF_FILE_LIST))) \
  $(sort $(wildcard $(GDF_ROOT)/syn/units/*.v))
export VERILOG_INCLUDE_DIRS = $(addprefix $(GDF_ROOT)/,$(patsubst +incdir+%,%,$(filter +incdir+%,$(GDF_FILE_LIST))))
export VERILOG_DEFINES = -DGDF_SYNTH_MACROS

# Units without a chain count take no top parameter.
GDF_CHAIN_UNITS = gdf_top gdf_csr gdf_evt gdf_gcl gdf_ofd gdf_dss gdf_pwr gdf_chz gdf_chz_streams
export VERILOG_TOP_PARAMS = $(if $(filter $(SYN_UNIT),$(GDF_CHAIN_UNITS)),NUM_CHAINS $(NUM_CHAINS))

export SDC_FILE = $(GDF_ROOT)/syn/constraint.sdc

# SYNTHESIS
# The yosys Verilog frontend derives one module per parameter set, where slang
# derives one per instance. With hierarchical synthesis below, a half-band
# stage or a chain tree that repeats is then mapped once instead of once per
# instance. make elab and make lint still read every file with slang.
export SYNTH_HDL_FRONTEND =
export SYNTH_ARGS = -noabc
# Each module above about 1000 NAND2 equivalents keeps its own hierarchy, so
# abc maps one half-band stage at a time and a stage repeated in every chain
# is mapped once. A flat channelizer did not leave abc in 38 minutes.
export SYNTH_HIERARCHICAL = 1
export SYNTH_CANONICALIZE_TCL = $(GDF_ROOT)/syn/keep_hierarchy.tcl
# abc maps with the area script, a single delay-targeted mapping pass. The
# speed script repeats its restructuring five times and spent several minutes
# on each half-band stage alone, while every path of the pipelined design
# already has about a third of the period to spare.
export ABC_AREA = 1
export ADDER_MAP_FILE =
export TMPDIR = /tmp

# MACROS
GDF_MACROS = fakeregfile_128x64 fakeregfile_64x64 fakeregfile_32x46 fakeram7_256x32
export ADDITIONAL_LIBS = $(foreach macro,$(GDF_MACROS),$(PLATFORM_DIR)/lib/NLDM/$(macro).lib)
export ADDITIONAL_LEFS = $(foreach macro,$(GDF_MACROS),$(PLATFORM_DIR)/lef/$(macro).lef)
export GDS_ALLOW_EMPTY = fake.*

# CORNERS
export CORNER = WC
export CORNERS = WC BC
export WC_LIB_FILES = $(WC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)
export BC_LIB_FILES = $(BC_NLDM_LIB_FILES) $(ADDITIONAL_LIBS)

# FLOORPLAN AND PLACEMENT
export CORE_UTILIZATION = 40
export CORE_ASPECT_RATIO = 1
export CORE_MARGIN = 2
export PLACE_DENSITY = 0.55
export MACRO_PLACE_HALO = 2 2

# REPORTS
export POST_FINAL_REPORT_TCL = $(GDF_ROOT)/syn/pnr_report.tcl
