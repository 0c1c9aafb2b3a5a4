PKT_TB_DIR   := $(BUILD)/select_tb/pkt
PKT_TB_BIN   := $(PKT_TB_DIR)/obj/Vtb_pkt
PKT_TB_KNOWN := dv/tb_pkt/known_issues.txt
PKT_TB_SEEDS ?= 1
PKT_TB_TESTS ?=
PKT_TB_CPP   := dv/tb_pkt/tb_pkt.cpp dv/model/ldm_select.cpp dv/model/ldm_unpack.cpp dv/model/ldm_aes.cpp \
                dv/model/ldm_train.cpp
PKT_TB_HDR   := dv/model/ldm_select.h dv/model/ldm_unpack.h dv/model/ldm_aes.h dv/model/ldm_train.h dv/common/client_port.h dv/common/sparse_mem.h dv/common/unit_bench.h
PKT_TB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LQ_RTL_F) $(CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)
PKT_TB_FLAGS := -O2 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb_pkt

.PHONY: test-pkt pkt-tb pkt-trace

$(PKT_TB_BIN): dv/tb_pkt/tb_pkt.sv $(PKT_TB_CPP) $(PKT_TB_HDR) $(PKT_TB_DEPS) $(LQ_RTL_F) $(CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_pkt \
	  -f $(LQ_RTL_F) -f $(CHECKERS_F) dv/tb_pkt/tb_pkt.sv $(abspath $(PKT_TB_CPP)) \
	  -CFLAGS "$(PKT_TB_FLAGS)" -LDFLAGS -lz \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

pkt-tb: $(PKT_TB_BIN)

test-pkt: pkt-tb
	$(PYTHON) dv/tb_topk/run_tests.py --known $(PKT_TB_KNOWN) --logs $(PKT_TB_DIR)/logs \
	  --seeds $(PKT_TB_SEEDS) $(if $(PKT_TB_TESTS),--tests $(PKT_TB_TESTS)) $(PKT_TB_BIN)

# Waveform build for debugging one test (TB_VCD=file.vcd)
pkt-trace:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(PKT_TB_DIR)/trace/Vtb_pkt PKT_TB_BIN=$(PKT_TB_DIR)/trace/Vtb_pkt \
	  SIM_OPTS='$(SIM_OPTS) --trace'

# LB BUILD
# The same bench with binary32 values, bfloat16 raw values and a 64-bit bus,
# checked against the model's LB quantization.
PKT_LB_DIR   := $(BUILD)/select_tb/pkt_lb
PKT_LB_BIN   := $(PKT_LB_DIR)/obj/Vtb_pkt
PKT_LB_KNOWN := dv/tb_pkt/known_issues_lb.txt
PKT_LB_DEPS  := $(filter %.v %.sv %.vh,$(shell cat $(LB_RTL_F) $(LB_CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)

.PHONY: test-pkt-lb pkt-lb-tb

$(PKT_LB_BIN): dv/tb_pkt/tb_pkt.sv $(PKT_TB_CPP) $(PKT_TB_HDR) $(PKT_LB_DEPS) $(LB_RTL_F) $(LB_CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_pkt \
	  -GELEM_FMT=1 -GBUS_BYTES=8 -f $(LB_RTL_F) -f $(LB_CHECKERS_F) dv/tb_pkt/tb_pkt.sv \
	  $(abspath $(PKT_TB_CPP)) -CFLAGS "$(PKT_TB_FLAGS) -DTB_LB=1" -LDFLAGS -lz \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

pkt-lb-tb: $(PKT_LB_BIN)

test-pkt-lb: pkt-lb-tb
	$(PYTHON) dv/tb_topk/run_tests.py --known $(PKT_LB_KNOWN) --logs $(PKT_LB_DIR)/logs \
	  --seeds $(PKT_TB_SEEDS) $(if $(PKT_TB_TESTS),--tests $(PKT_TB_TESTS)) $(PKT_LB_BIN)
