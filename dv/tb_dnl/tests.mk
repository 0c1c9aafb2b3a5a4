DNL_TB_DIR   := $(BUILD)/dnl_tb/lq
DNL_TB_BIN   := $(DNL_TB_DIR)/obj/Vtb_dnl
DNL_TB_KNOWN := dv/tb_dnl/known_issues.txt
DNL_TB_SEEDS ?= 1
DNL_TB_TESTS ?=
DNL_TB_MODEL ?= dv/tb/downlink.cpp dv/model/ldm_merge.cpp
DNL_TB_CPP   := dv/tb_dnl/tb_dnl.cpp $(DNL_TB_MODEL)
DNL_TB_HDR   := dv/tb/downlink.h dv/model/ldm_merge.h dv/model/ldm_model.h dv/common/client_port.h \
                dv/common/sparse_mem.h dv/common/unit_bench.h
DNL_TB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LQ_RTL_F) $(CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)
DNL_TB_FLAGS := -O2 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb

.PHONY: test-dnl dnl-tb dnl-trace

$(DNL_TB_BIN): dv/tb_dnl/tb_dnl.sv $(DNL_TB_CPP) $(DNL_TB_HDR) $(DNL_TB_DEPS) $(LQ_RTL_F) $(CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_dnl \
	  -f $(LQ_RTL_F) -f $(CHECKERS_F) dv/tb_dnl/tb_dnl.sv $(abspath $(DNL_TB_CPP)) \
	  -CFLAGS "$(DNL_TB_FLAGS)" -LDFLAGS -lz \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

dnl-tb: $(DNL_TB_BIN)

test-dnl: dnl-tb
	$(PYTHON) dv/tb_topk/run_tests.py --known $(DNL_TB_KNOWN) --logs $(DNL_TB_DIR)/logs \
	  --seeds $(DNL_TB_SEEDS) $(if $(DNL_TB_TESTS),--tests $(DNL_TB_TESTS)) $(DNL_TB_BIN)

# Waveform build for debugging one test (TB_VCD=file.vcd)
dnl-trace:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(DNL_TB_DIR)/trace/Vtb_dnl DNL_TB_BIN=$(DNL_TB_DIR)/trace/Vtb_dnl \
	  SIM_OPTS='$(SIM_OPTS) --trace'

# LB BUILD
# The same bench with bfloat16 values, binary32 g and a 64-bit bus.
DNL_LB_DIR   := $(BUILD)/dnl_tb/lb
DNL_LB_BIN   := $(DNL_LB_DIR)/obj/Vtb_dnl
DNL_LB_KNOWN := dv/tb_dnl/known_issues_lb.txt
DNL_LB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LB_RTL_F) $(LB_CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)

.PHONY: test-dnl-lb dnl-lb-tb

$(DNL_LB_BIN): dv/tb_dnl/tb_dnl.sv $(DNL_TB_CPP) $(DNL_TB_HDR) $(DNL_LB_DEPS) $(LB_RTL_F) $(LB_CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_dnl \
	  -GELEM_FMT=1 -GBUS_BYTES=8 -f $(LB_RTL_F) -f $(LB_CHECKERS_F) dv/tb_dnl/tb_dnl.sv \
	  $(abspath $(DNL_TB_CPP)) -CFLAGS "$(DNL_TB_FLAGS) -DTB_LB=1" -LDFLAGS -lz \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

dnl-lb-tb: $(DNL_LB_BIN)

test-dnl-lb: dnl-lb-tb
	$(PYTHON) dv/tb_topk/run_tests.py --known $(DNL_LB_KNOWN) --logs $(DNL_LB_DIR)/logs \
	  --seeds $(DNL_TB_SEEDS) $(if $(DNL_TB_TESTS),--tests $(DNL_TB_TESTS)) $(DNL_LB_BIN)
