# Runner and SoftFloat comparison shared with the optimizer arithmetic bench
VECTOR_BENCH_HDR := dv/common/vector_bench.h dv/common/unit_bench.h
VECTOR_REF_PY    := dv/common/binary32_ref.py

FP32_TB_DIR     := $(BUILD)/fp32_tb
FP32_TB_BIN     := $(FP32_TB_DIR)/obj/Vtb_fp32
FP32_TB_VECTORS := $(FP32_TB_DIR)/vectors
FP32_TB_KNOWN   := dv/tb_fp32/known_issues.txt
FP32_TB_SEED    ?= 1
FP32_TB_COUNT   ?= 40000
FP32_RTL_F      := rtl/ldm_fp32.f
FP32_CHECKERS_F := dv/checkers/checkers_fp32.f
FP32_TOPS       := ldm_fp32_add ldm_fp32_mul ldm_bf16_round ldm_pool_lane_bf16 \
                   ldm_opt_lane_bf16 ldm_opt_sumsq_f32 ldm_opt_param_f32 ldm_opt_rsqrt_f32
# The pooling lane and its buffers, until the LB build has a file list
FP32_LANE_RTL   := rtl/wrap/ldm_ram_2p.v $(wildcard rtl/wrap/sim/ldm_macro_2p_*.v) rtl/core/ldm_pool_lane_bf16.v
FP32_TB_DEPS    := $(filter %.v %.sv %.vh,$(shell cat $(FP32_RTL_F) $(FP32_CHECKERS_F) 2>/dev/null)) $(FP32_LANE_RTL) $(wildcard $(INCLUDE)/*.vh)

.PHONY: test-fp32 fp32-tb fp32-vectors fp32-trace lint-fp32

# Verilator and slang on each unit alone, with its bound checker
lint-fp32: $(VERILATOR_WAIVERS) $(SLANG_WAIVERS)
	@for top in $(FP32_TOPS); do \
	  echo "lint $$top"; \
	  $(VERILATOR) --lint-only -Wall -I$(INCLUDE) --top-module $$top \
	    $(VERILATOR_WAIVERS) -f $(FP32_RTL_F) $(FP32_LANE_RTL) -f $(FP32_CHECKERS_F) || exit 1; \
	  $(SLANG) --top $$top -I $(INCLUDE) -Wextra -Werror -q \
	    -f $(SLANG_WAIVERS) -f $(FP32_RTL_F) $(FP32_LANE_RTL) -f $(FP32_CHECKERS_F) || exit 1; \
	done

$(FP32_TB_BIN): dv/tb_fp32/tb_fp32.sv dv/tb_fp32/tb_fp32.cpp $(VECTOR_BENCH_HDR) $(FP32_TB_DEPS) $(FP32_RTL_F) $(FP32_CHECKERS_F)
	@mkdir -p $(@D)
	@$(SIM_VERILATE) $(SIM_OPTS) -Wno-fatal --cc --exe --build -Mdir $(@D) --top-module tb_fp32 \
	  -f $(FP32_RTL_F) $(FP32_LANE_RTL) -f $(FP32_CHECKERS_F) dv/tb_fp32/tb_fp32.sv $(abspath dv/tb_fp32/tb_fp32.cpp) \
	  -CFLAGS "-O2 -std=c++17 -I$(CURDIR)/dv/common" \
	  > $(@D)/build.log 2>&1 || { tail -n 40 $(@D)/build.log; exit 1; }

# Expected results come from SoftFloat, see binary32_ref.py for the NaN rule
$(FP32_TB_VECTORS)/groups.txt: dv/tb_fp32/gen_vectors.py $(VECTOR_REF_PY) $(PYDEPS_STAMP)
	@mkdir -p $(@D)
	$(PYDEPS_ENV) $(PYTHON) dv/tb_fp32/gen_vectors.py --out $(@D) --seed $(FP32_TB_SEED) --count $(FP32_TB_COUNT)

fp32-vectors: $(FP32_TB_VECTORS)/groups.txt

fp32-tb: $(FP32_TB_BIN)

test-fp32: fp32-tb fp32-vectors
	$(FP32_TB_BIN) +vectors=$(FP32_TB_VECTORS) +known=$(FP32_TB_KNOWN) +seed=$(FP32_TB_SEED)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) test-fp32-x

# Four-state run: every result of known operands must be known. The two-state
# bench above cannot see an unknown bit that a result depends on.
FP32_X_DIR := $(FP32_TB_DIR)/x
FP32_X_SRC := -I$(INCLUDE) rtl/core/ldm_mul16.v rtl/core/ldm_fp32_add.v rtl/core/ldm_fp32_mul.v \
              rtl/core/ldm_bf16_round.v dv/checkers/ldm_fp32_add_chk.sv dv/checkers/ldm_fp32_mul_chk.sv \
              dv/checkers/ldm_bf16_round_chk.sv dv/tb_fp32/tb_fp32_x.sv

.PHONY: fp32-x-elab test-fp32-x

fp32-x-elab:
	@mkdir -p $(FP32_X_DIR)
	@$(call elab_4state,tb_fp32_x,$(FP32_X_SRC)) > $(FP32_X_DIR)/elab.log 2>&1 || \
	  { tail -n 20 $(FP32_X_DIR)/elab.log; echo "fp32_x: does not elaborate"; exit 1; }

test-fp32-x: fp32-x-elab
	@$(call sim_4state,tb_fp32_x,$(FP32_X_SRC)) > $(FP32_X_DIR)/run.log 2>&1 && \
	  grep '^PASS fp32_x' $(FP32_X_DIR)/run.log || \
	  { grep '^FAIL fp32_x' $(FP32_X_DIR)/run.log | head -n 5; tail -n 5 $(FP32_X_DIR)/run.log; \
	    echo "FAIL fp32_x: the four-state run failed ($(FP32_X_DIR)/run.log)"; exit 1; }

# Waveform build for debugging (TB_VCD=file.vcd)
fp32-trace:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(FP32_TB_DIR)/trace/Vtb_fp32 FP32_TB_BIN=$(FP32_TB_DIR)/trace/Vtb_fp32 \
	  SIM_OPTS='$(SIM_OPTS) --trace'
