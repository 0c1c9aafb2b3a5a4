OPTF32_TB_DIR     := $(BUILD)/optf32_tb
OPTF32_TB_BIN     := $(OPTF32_TB_DIR)/obj/Vtb_optf32
OPTF32_TB_VECTORS := $(OPTF32_TB_DIR)/vectors
OPTF32_TB_KNOWN   := dv/tb_optf32/known_issues.txt
OPTF32_TB_SEED    ?= 1
OPTF32_TB_COUNT   ?= 20000
OPTF32_RTL_F      := rtl/ldm_fp32.f
OPTF32_CHECKERS_F := dv/checkers/checkers_fp32.f
OPTF32_TB_DEPS    := $(filter %.v %.sv %.vh,$(shell cat $(OPTF32_RTL_F) $(OPTF32_CHECKERS_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)

.PHONY: test-optf32 optf32-tb optf32-vectors optf32-trace

$(OPTF32_TB_BIN): dv/tb_optf32/tb_optf32.sv dv/tb_optf32/tb_optf32.cpp $(VECTOR_BENCH_HDR) $(OPTF32_TB_DEPS) $(OPTF32_RTL_F) $(OPTF32_CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_optf32 \
	  -f $(OPTF32_RTL_F) -f $(OPTF32_CHECKERS_F) dv/tb_optf32/tb_optf32.sv $(abspath dv/tb_optf32/tb_optf32.cpp) \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/common" \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Expected results come from SoftFloat, see gen_vectors.py
$(OPTF32_TB_VECTORS)/groups.txt: dv/tb_optf32/gen_vectors.py $(VECTOR_REF_PY) $(PYDEPS_STAMP)
	@mkdir -p $(@D)
	$(PYDEPS_ENV) $(PYTHON) dv/tb_optf32/gen_vectors.py --out $(@D) --seed $(OPTF32_TB_SEED) --count $(OPTF32_TB_COUNT)

optf32-vectors: $(OPTF32_TB_VECTORS)/groups.txt

optf32-tb: $(OPTF32_TB_BIN)

test-optf32: optf32-tb optf32-vectors
	$(OPTF32_TB_BIN) +vectors=$(OPTF32_TB_VECTORS) +known=$(OPTF32_TB_KNOWN) +seed=$(OPTF32_TB_SEED)

# Waveform build for debugging (TB_VCD=file.vcd)
optf32-trace:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(OPTF32_TB_DIR)/trace/Vtb_optf32 OPTF32_TB_BIN=$(OPTF32_TB_DIR)/trace/Vtb_optf32 \
	  SIM_OPTS='$(SIM_OPTS) --trace'
