# AES MODEL SELF-TEST
# The model's AES-128 against the FIPS-197 and SP 800-38A vectors and against
# OpenSSL's libcrypto on random keys, with the sample extraction. It needs no
# simulator.
AES_MODEL_DIR := $(BUILD)/aes_model
AES_MODEL_BIN := $(AES_MODEL_DIR)/aes_selftest
AES_MODEL_SRC := dv/model/aes_selftest.cpp dv/model/ldm_aes.cpp

.PHONY: test-aes-model

$(AES_MODEL_BIN): $(AES_MODEL_SRC) dv/model/ldm_aes.h
	@mkdir -p $(@D)
	$(CXX) -std=c++17 -O2 -Wall -Wextra -I$(CURDIR)/dv/model -o $@ $(AES_MODEL_SRC) -lcrypto

test-aes-model: $(AES_MODEL_BIN)
	@$(AES_MODEL_BIN)

# UNIT BENCH
# One bench, built with BLOCK_CYCLES 2 on the LQ file list and 1 on the LB
# list. Test names end in _lq or _lb, so one run and one known-issues list
# take both builds. The unit's bound checker joins when its file exists.
AES_TB_DIR    := $(BUILD)/aes_tb
AES_TB_KNOWN  := dv/tb_aes/known_issues.txt
AES_TB_SEEDS  ?= 1
AES_TB_TESTS  ?=
AES_TB_BUILDS ?= lq lb
AES_TB_CPP    := dv/tb_aes/tb_aes.cpp dv/model/ldm_aes.cpp
AES_TB_HDR    := dv/model/ldm_aes.h dv/common/unit_bench.h
AES_TB_FLAGS  := -O2 -std=c++17 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model
AES_TB_CHK    := $(wildcard dv/checkers/ldm_aes_chk.sv)
AES_TB_RTL    := $(wildcard rtl/core/ldm_aes*.v)

aes_tb_list    = $(if $(filter lb,$(1)),$(LB_RTL_F),$(LQ_RTL_F))
aes_tb_checker = $(if $(filter lb,$(1)),$(LB_CHECKERS_F),$(CHECKERS_F))
aes_tb_cycles  = $(if $(filter lb,$(1)),1,2)
aes_tb_extra   = $(filter-out $(shell cat $(call aes_tb_list,$(1)) $(call aes_tb_checker,$(1)) 2>/dev/null),$(AES_TB_RTL) $(AES_TB_CHK))

.PHONY: test-aes aes-tb

define AES_TB_BUILD
$(AES_TB_DIR)/$(1)/obj/Vtb_aes: dv/tb_aes/tb_aes.sv $(AES_TB_CPP) $(AES_TB_HDR) $(AES_TB_RTL) $(AES_TB_CHK) \
                                $(call aes_tb_list,$(1)) $(call aes_tb_checker,$(1)) $(wildcard $(INCLUDE)/*.vh)
	@mkdir -p $$(@D)
	@$$(SIM_VERILATE) $$(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $$(@D) --top-module tb_aes \
	  -GBLOCK_CYCLES=$(call aes_tb_cycles,$(1)) -f $(call aes_tb_list,$(1)) -f $(call aes_tb_checker,$(1)) \
	  $(call aes_tb_extra,$(1)) dv/tb_aes/tb_aes.sv $(abspath $(AES_TB_CPP)) \
	  -CFLAGS "$(AES_TB_FLAGS) -DTB_BLOCK_CYCLES=$(call aes_tb_cycles,$(1))" \
	  > $$(@D)/build.log 2>&1 || { tail -n 40 $$(@D)/build.log; exit 1; }
endef
$(foreach b,lq lb,$(eval $(call AES_TB_BUILD,$(b))))

aes-tb: $(foreach b,$(AES_TB_BUILDS),$(AES_TB_DIR)/$(b)/obj/Vtb_aes)

test-aes: aes-tb
	$(PYTHON) dv/tb_topk/run_tests.py --known $(AES_TB_KNOWN) --logs $(AES_TB_DIR)/logs \
	  --seeds $(AES_TB_SEEDS) $(if $(AES_TB_TESTS),--tests $(AES_TB_TESTS)) \
	  $(foreach b,$(AES_TB_BUILDS),$(AES_TB_DIR)/$(b)/obj/Vtb_aes)
