TOPK_TB_DIR   := $(BUILD)/select_tb/topk
TOPK_TB_BIN   := $(TOPK_TB_DIR)/obj/Vtb_topk
TOPK_TB_CHECK := $(TOPK_TB_DIR)/model_check
TOPK_TB_KNOWN := dv/tb_topk/known_issues.txt
TOPK_TB_SEEDS ?= 1
TOPK_TB_TESTS ?=
TOPK_TB_MODEL := dv/model/ldm_select.cpp dv/model/ldm_unpack.cpp dv/model/ldm_aes.cpp dv/model/ldm_train.cpp
TOPK_TB_CPP   := dv/tb_topk/tb_topk.cpp $(TOPK_TB_MODEL)
TOPK_TB_HDR   := dv/model/ldm_select.h dv/model/ldm_unpack.h dv/model/ldm_aes.h dv/model/ldm_train.h dv/common/client_port.h dv/common/sparse_mem.h dv/common/unit_bench.h
TOPK_TB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LQ_RTL_F) $(CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)
TOPK_TB_FLAGS := -O2 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb_pkt

.PHONY: test-topk topk-tb topk-trace

$(TOPK_TB_BIN): dv/tb_topk/tb_topk.sv $(TOPK_TB_CPP) $(TOPK_TB_HDR) $(TOPK_TB_DEPS) $(LQ_RTL_F) $(CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_topk \
	  -f $(LQ_RTL_F) -f $(CHECKERS_F) dv/tb_topk/tb_topk.sv $(abspath $(TOPK_TB_CPP)) \
	  -CFLAGS "$(TOPK_TB_FLAGS)" -LDFLAGS -lz \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

$(TOPK_TB_CHECK): dv/tb_topk/model_check.cpp $(TOPK_TB_MODEL) $(TOPK_TB_HDR)
	@mkdir -p $(@D)
	$(CXX) -O2 -std=c++17 -Idv/common -Idv/model -o $@ dv/tb_topk/model_check.cpp $(TOPK_TB_MODEL) -lz

topk-tb: $(TOPK_TB_BIN) $(TOPK_TB_CHECK)

# The model checks run first and leave the cases that NumPy checks.
test-topk: topk-tb
	$(PYTHON) dv/tb_topk/run_tests.py --known $(TOPK_TB_KNOWN) --logs $(TOPK_TB_DIR)/logs \
	  --seeds $(TOPK_TB_SEEDS) $(if $(TOPK_TB_TESTS),--tests $(TOPK_TB_TESTS)) \
	  --check "$(TOPK_TB_CHECK) +dump=$(TOPK_TB_DIR)/selection_cases.txt" \
	  --check "$(PYTHON) dv/tb_topk/select_check.py $(TOPK_TB_DIR)/selection_cases.txt" \
	  $(TOPK_TB_BIN)

# Waveform build for debugging one test (TB_VCD=file.vcd)
topk-trace:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(TOPK_TB_DIR)/trace/Vtb_topk TOPK_TB_BIN=$(TOPK_TB_DIR)/trace/Vtb_topk \
	  SIM_OPTS='$(SIM_OPTS) --trace'

# LB BUILD
# The same bench with binary32 lanes and a 64-bit bus. Its expected values
# come from the model's LB arithmetic.
TOPK_LB_DIR   := $(BUILD)/select_tb/topk_lb
TOPK_LB_BIN   := $(TOPK_LB_DIR)/obj/Vtb_topk
TOPK_LB_KNOWN := dv/tb_topk/known_issues_lb.txt
TOPK_LB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LB_RTL_F) $(LB_CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)

.PHONY: test-topk-lb topk-lb-tb

$(TOPK_LB_BIN): dv/tb_topk/tb_topk.sv $(TOPK_TB_CPP) $(TOPK_TB_HDR) $(TOPK_LB_DEPS) $(LB_RTL_F) $(LB_CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_topk \
	  -GELEM_FMT=1 -GBUS_BYTES=8 -f $(LB_RTL_F) -f $(LB_CHECKERS_F) dv/tb_topk/tb_topk.sv \
	  $(abspath $(TOPK_TB_CPP)) -CFLAGS "$(TOPK_TB_FLAGS) -DTB_LB=1" -LDFLAGS -lz \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

topk-lb-tb: $(TOPK_LB_BIN)

test-topk-lb: topk-lb-tb
	$(PYTHON) dv/tb_topk/run_tests.py --known $(TOPK_LB_KNOWN) --logs $(TOPK_LB_DIR)/logs \
	  --seeds $(TOPK_TB_SEEDS) $(if $(TOPK_TB_TESTS),--tests $(TOPK_TB_TESTS)) $(TOPK_LB_BIN)
