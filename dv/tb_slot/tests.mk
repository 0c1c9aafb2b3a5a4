SLOT_TB_DIR   := $(BUILD)/slot_tb
SLOT_TB_BIN   := $(SLOT_TB_DIR)/obj/Vtb_slot
SLOT_TB_KNOWN := dv/tb_slot/known_issues.txt
SLOT_TB_SEEDS ?= 1
SLOT_TB_TESTS ?=
SLOT_TB_MODEL := dv/model/ldm_train.cpp
SLOT_TB_CPP   := dv/tb_slot/tb_slot.cpp $(SLOT_TB_MODEL)
SLOT_TB_HDR   := dv/tb_slot/slot_bench.h dv/model/ldm_train.h dv/model/ldm_fp32.h dv/common/client_port.h \
                 dv/common/sparse_mem.h dv/common/unit_bench.h
SLOT_TB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LQ_RTL_F) $(CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)
SLOT_CXXFLAGS := -O2 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb_slot

# Parameters of each build: element format, lanes and adder stages of the
# accumulator. The bench top takes the first two, the C++ bench all three.
SLOT_LQ_PARAMS := -GELEM_FMT=0 -GLANES=2 -GBUS_W=32
SLOT_LQ_BUILD  := -DSLOT_ELEM_FMT=0 -DSLOT_LANES=2 -DSLOT_ADD_STAGES=2
SLOT_LB_PARAMS := -GELEM_FMT=1 -GLANES=4 -GBUS_W=64
SLOT_LB_BUILD  := -DSLOT_ELEM_FMT=1 -DSLOT_LANES=4 -DSLOT_ADD_STAGES=3
SLOT_TB_FLAGS  := $(SLOT_CXXFLAGS) $(SLOT_LQ_BUILD)

# Units of the slot pipeline not yet in the build's file list
SLOT_TB_RTL   := $(filter-out $(shell cat $(LQ_RTL_F) 2>/dev/null),$(wildcard rtl/core/ldm_idx_dedup*.v rtl/core/ldm_gacc*.v))
SLOT_TB_CHK   := $(filter-out $(shell cat $(CHECKERS_F) 2>/dev/null),$(wildcard dv/checkers/ldm_idx_dedup_chk.sv dv/checkers/ldm_gacc_chk.sv))
SLOT_OPT_BIN  := $(SLOT_TB_DIR)/opt_cases
SLOT_OPT_TXT  := $(SLOT_TB_DIR)/opt_cases.txt

.PHONY: test-slot slot-tb slot-trace

# LB build of the same top and bench: four binary32 lanes and the gradient stream port
SLOT_LB_DIR   := $(BUILD)/slot_lb_tb
SLOT_LB_BIN   := $(SLOT_LB_DIR)/obj/Vtb_slot
SLOT_LB_KNOWN := dv/tb_slot/known_issues_lb.txt
SLOT_LB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LB_RTL_F) $(LB_CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)
SLOT_LB_FLAGS := $(SLOT_CXXFLAGS) $(SLOT_LB_BUILD)

$(SLOT_TB_BIN): dv/tb_slot/tb_slot.sv $(SLOT_TB_CPP) $(SLOT_TB_HDR) $(SLOT_TB_DEPS) $(SLOT_TB_RTL) $(SLOT_TB_CHK) $(LQ_RTL_F) $(CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_slot $(SLOT_LQ_PARAMS) \
	  -f $(LQ_RTL_F) $(SLOT_TB_RTL) -f $(CHECKERS_F) $(SLOT_TB_CHK) dv/tb_slot/tb_slot.sv $(abspath $(SLOT_TB_CPP)) \
	  -CFLAGS "$(SLOT_TB_FLAGS)" \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# The optimizer cases are written by the C++ model and recomputed in Python.
$(SLOT_OPT_TXT): dv/tb_slot/opt_cases.cpp $(SLOT_TB_MODEL) dv/model/ldm_train.h
	@mkdir -p $(@D)
	$(CXX) -O2 -std=c++17 -Idv/common -Idv/model -o $(SLOT_OPT_BIN) dv/tb_slot/opt_cases.cpp $(SLOT_TB_MODEL)
	$(SLOT_OPT_BIN) $@

$(SLOT_LB_BIN): dv/tb_slot/tb_slot.sv $(SLOT_TB_CPP) $(SLOT_TB_HDR) $(SLOT_LB_DEPS) $(LB_RTL_F) $(LB_CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_slot $(SLOT_LB_PARAMS) \
	  -f $(LB_RTL_F) -f $(LB_CHECKERS_F) dv/tb_slot/tb_slot.sv $(abspath $(SLOT_TB_CPP)) \
	  -CFLAGS "$(SLOT_LB_FLAGS)" \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

slot-tb: $(SLOT_TB_BIN) $(SLOT_OPT_TXT) $(SLOT_LB_BIN)

# Both builds, then one total line for the summary of CI
test-slot: slot-tb
	@mkdir -p $(SLOT_TB_DIR) $(SLOT_LB_DIR)
	@status=0; \
	  $(PYTHON) dv/tb_topk/run_tests.py --known $(SLOT_TB_KNOWN) --logs $(SLOT_TB_DIR)/logs \
	    --seeds $(SLOT_TB_SEEDS) $(if $(SLOT_TB_TESTS),--tests $(SLOT_TB_TESTS)) \
	    --check "$(PYTHON) dv/tb_slot/opt_check.py $(SLOT_OPT_TXT)" \
	    $(SLOT_TB_BIN) > $(SLOT_TB_DIR)/results.txt 2>&1 || status=1; \
	  cat $(SLOT_TB_DIR)/results.txt; \
	  $(PYTHON) dv/tb_topk/run_tests.py --known $(SLOT_LB_KNOWN) --logs $(SLOT_LB_DIR)/logs \
	    --seeds $(SLOT_TB_SEEDS) $(if $(SLOT_LB_TESTS),--tests $(SLOT_LB_TESTS)) \
	    $(SLOT_LB_BIN) > $(SLOT_LB_DIR)/results.txt 2>&1 || status=1; \
	  cat $(SLOT_LB_DIR)/results.txt; \
	  awk '/^[0-9]+ passed, [0-9]+ failed/ { passed += $$1; failed += $$3; runs++ } \
	    END { if (runs != 2) failed++; printf "test-slot: %d passed, %d failed\n", passed, failed }' \
	    $(SLOT_TB_DIR)/results.txt $(SLOT_LB_DIR)/results.txt; \
	  exit $$status

# Waveform build for debugging one test (TB_VCD=file.vcd)
slot-trace:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(SLOT_TB_DIR)/trace/Vtb_slot SLOT_TB_BIN=$(SLOT_TB_DIR)/trace/Vtb_slot \
	  SIM_OPTS='$(SIM_OPTS) --trace'
