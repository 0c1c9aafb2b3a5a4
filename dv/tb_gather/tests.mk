GATHER_TB_DIR   := $(BUILD)/gather_tb
GATHER_TB_TOP   := dv/tb_gather/tb_gather.sv
GATHER_TB_CPP   := dv/tb_gather/tb_gather.cpp dv/common/mem_port_model.cpp
GATHER_TB_HDR   := dv/common/mem_port_model.h
GATHER_TB_RTL   := $(LQ_RTL_F) $(wildcard rtl/core/*.v rtl/wrap/*.v rtl/wrap/sim/*.v rtl/include/*.vh)
GATHER_TB_KNOWN := dv/tb_gather/known_issues.txt
GATHER_TB_COV   := dv/checkers/cover/ldm_gather_cov.sv
GATHER_TB_SEEDS ?= 1
GATHER_TB_TESTS ?=

# Modules missing from the file list are taken from the RTL folders.
GATHER_TB_LIBS  := -y rtl/core -y rtl/wrap -y rtl/wrap/sim +libext+.v

.PHONY: test-gather gather-tb

define gather_tb_build
$(GATHER_TB_DIR)/b$(1)/Vtb_gather: $(GATHER_TB_TOP) $(GATHER_TB_CPP) $(GATHER_TB_HDR) $(GATHER_TB_RTL) $(GATHER_TB_COV)
	@mkdir -p $$(@D)
	@$$(SIM_VERILATE) $$(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $$(@D) --top-module tb_gather \
	  -GBUS_BYTES=$(1) -GBURST_BOUND=$(2) -f $$(LQ_RTL_F) $$(GATHER_TB_LIBS) $$(GATHER_TB_COV) $$(GATHER_TB_TOP) $$(GATHER_TB_CPP) \
	  -CFLAGS "-O2 -std=c++17 -I$$(CURDIR)/dv/common -DTB_BUS_BYTES=$(1) -DTB_BURST_BOUND=$(2)" \
	  > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef

$(eval $(call gather_tb_build,4,1024))
$(eval $(call gather_tb_build,8,4096))

gather-tb: $(GATHER_TB_DIR)/b4/Vtb_gather $(GATHER_TB_DIR)/b8/Vtb_gather

test-gather: gather-tb
	$(PYTHON) dv/tb_gather/run_tests.py --known $(GATHER_TB_KNOWN) --seeds $(GATHER_TB_SEEDS) \
	  $(if $(GATHER_TB_TESTS),--tests $(GATHER_TB_TESTS)) \
	  $(GATHER_TB_DIR)/b4/Vtb_gather $(GATHER_TB_DIR)/b8/Vtb_gather
