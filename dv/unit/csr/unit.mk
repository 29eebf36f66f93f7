# Unit tests of gdf_csr.

ROOT ?= $(CURDIR)
CSR_BUILD := $(ROOT)/build/unit-csr
CSR_RTL := $(ROOT)/rtl/gdf_csr_cnt.v $(ROOT)/rtl/gdf_csr.v
CSR_SVA := $(ROOT)/dv/sva/gdf_csr_sva.sv
CSR_TB := $(ROOT)/dv/unit/csr/tb_csr.cpp
CSR_INC := $(ROOT)/rtl/include/gdf_defs.vh $(ROOT)/rtl/include/gdf_regs.vh

# The bound checkers sample rst_n in disable iff, which Verilator reports as
# SYNCASYNCNET on the RTL reset port. The RTL alone is linted without it.
CSR_VFLAGS := --cc --exe --build -j 2 --assert -Wall -Wno-SYNCASYNCNET \
  -I$(ROOT)/rtl/include --top-module gdf_csr -MAKEFLAGS "OPT_FAST=-O2"

.PHONY: unit-csr unit-csr-build unit-csr-lint

$(CSR_BUILD)/n4/Vgdf_csr: $(CSR_RTL) $(CSR_SVA) $(CSR_TB) $(CSR_INC)
	mkdir -p $(CSR_BUILD)/n4
	verilator $(CSR_VFLAGS) -Mdir $(CSR_BUILD)/n4 -CFLAGS -DTB_NUM_CHAINS=4 \
	  $(CSR_RTL) $(CSR_SVA) $(CSR_TB) -o Vgdf_csr >$(CSR_BUILD)/n4.log

$(CSR_BUILD)/n2/Vgdf_csr: $(CSR_RTL) $(CSR_SVA) $(CSR_TB) $(CSR_INC)
	mkdir -p $(CSR_BUILD)/n2
	verilator $(CSR_VFLAGS) -Mdir $(CSR_BUILD)/n2 -GNUM_CHAINS=2 -CFLAGS -DTB_NUM_CHAINS=2 \
	  $(CSR_RTL) $(CSR_SVA) $(CSR_TB) -o Vgdf_csr >$(CSR_BUILD)/n2.log

$(CSR_BUILD)/cnt/Vgdf_csr_cnt: $(ROOT)/rtl/gdf_csr_cnt.v $(ROOT)/dv/unit/csr/tb_cnt.cpp
	mkdir -p $(CSR_BUILD)/cnt
	verilator --cc --exe --build -j 2 --assert -Wall -MAKEFLAGS "OPT_FAST=-O2" \
	  -Mdir $(CSR_BUILD)/cnt -GCOUNT=8 -GWIDTH=4 --top-module gdf_csr_cnt \
	  $(ROOT)/rtl/gdf_csr_cnt.v $(ROOT)/dv/unit/csr/tb_cnt.cpp -o Vgdf_csr_cnt >$(CSR_BUILD)/cnt.log

unit-csr-lint:
	verilator --lint-only -Wall -I$(ROOT)/rtl/include --top-module gdf_csr $(CSR_RTL)
	slang -q -I$(ROOT)/rtl/include --top gdf_csr $(CSR_RTL)

unit-csr-build: $(CSR_BUILD)/n4/Vgdf_csr $(CSR_BUILD)/n2/Vgdf_csr $(CSR_BUILD)/cnt/Vgdf_csr_cnt

unit-csr: unit-csr-lint unit-csr-build
	$(CSR_BUILD)/n4/Vgdf_csr reset
	$(CSR_BUILD)/n4/Vgdf_csr regs
	$(CSR_BUILD)/n4/Vgdf_csr commit
	$(CSR_BUILD)/n4/Vgdf_csr counters
	$(CSR_BUILD)/n4/Vgdf_csr timestamp
	$(CSR_BUILD)/n2/Vgdf_csr all csr_two_chains
	$(CSR_BUILD)/cnt/Vgdf_csr_cnt
