# Line and branch coverage of the RTL over every testbench, on the open simulator

COV_DIR     := $(BUILD)/cov
COV_TARGET  := 90
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_PLAN    := doc/test_plan.rst
COV_DUMP    := dv/coverage/ldm_cov_dump.sv dv/coverage/ldm_cov_dump.cpp
VERILATOR_COVERAGE ?= $(VERILATOR)_coverage
COV_BUILDS  := cov-build-top cov-build-gather cov-build-topk cov-build-pkt cov-build-slot \
               cov-build-lb cov-build-topk-lb cov-build-pkt-lb cov-build-slot-lb cov-build-fp32 cov-build-optf32 \
               cov-build-aes

# The bench fragments build with the open simulator in place of the team's,
# with the coverage options and the module that writes the counts. Functions
# are split because the one that registers the points of the top level had not
# compiled after 20 minutes as one piece.
cov_sim = $(VERILATOR) $(COV_OPTS) --output-split-cfuncs 1000 -DLDM_COV_TOP=$(1) dv/coverage/ldm_cov_dump.sv $(abspath dv/coverage/ldm_cov_dump.cpp)

COV_TOP_BIN    := $(COV_DIR)/top/Vtb_lq
COV_GATHER_BIN := $(COV_DIR)/gather/b4/Vtb_gather $(COV_DIR)/gather/b8/Vtb_gather
COV_TOPK_BIN   := $(COV_DIR)/topk/obj/Vtb_topk
COV_PKT_BIN    := $(COV_DIR)/pkt/obj/Vtb_pkt
COV_SLOT_BIN   := $(COV_DIR)/slot/obj/Vtb_slot
COV_AES_BIN    := $(COV_DIR)/aes/lq/obj/Vtb_aes

# The LB top level builds through its own target with LB_OBJ and LB_SIM set,
# so only the binary's name is repeated here.
COV_LB_OBJ      := $(COV_DIR)/lb/obj
COV_LB_BIN      := $(COV_LB_OBJ)/Vtb_lb
COV_TOPK_LB_BIN := $(COV_DIR)/topk_lb/obj/Vtb_topk
COV_PKT_LB_BIN  := $(COV_DIR)/pkt_lb/obj/Vtb_pkt
COV_SLOT_LB_BIN := $(COV_DIR)/slot_lb/obj/Vtb_slot
COV_FP32_BIN    := $(COV_DIR)/fp32/obj/Vtb_fp32
COV_OPTF32_BIN  := $(COV_DIR)/optf32/obj/Vtb_optf32
COV_AES_LB_BIN  := $(COV_DIR)/aes/lb/obj/Vtb_aes

# Seeds as each bench runs its own tests. The binary32 benches run all their
# vector groups in one process, on the vectors of their own make targets.
# The top levels come first because they hold the longest tests. The lists
# are expanded late, because the bench fragments are read after this file.
COV_RUNS_TOP = lb:$(COV_LB_BIN) \
               top:$(COV_TOP_BIN)
COV_RUNS_UNITS = gather_b4:$(word 1,$(COV_GATHER_BIN)):+seed=1 \
                 gather_b8:$(word 2,$(COV_GATHER_BIN)):+seed=1 \
                 topk:$(COV_TOPK_BIN):+seed=1 \
                 pkt:$(COV_PKT_BIN):+seed=1 \
                 slot:$(COV_SLOT_BIN):+seed=1 \
                 topk_lb:$(COV_TOPK_LB_BIN):+seed=1 \
                 pkt_lb:$(COV_PKT_LB_BIN):+seed=1 \
                 slot_lb:$(COV_SLOT_LB_BIN):+seed=1 \
                 aes:$(COV_AES_BIN):+seed=1 \
                 aes_lb:$(COV_AES_LB_BIN):+seed=1 \
                 fp32=vectors:$(COV_FP32_BIN):+vectors=$(FP32_TB_VECTORS):+known=$(FP32_TB_KNOWN):+seed=$(FP32_TB_SEED) \
                 optf32=vectors:$(COV_OPTF32_BIN):+vectors=$(OPTF32_TB_VECTORS):+known=$(OPTF32_TB_KNOWN):+seed=$(OPTF32_TB_SEED)
COV_RUNS = $(COV_RUNS_TOP) $(COV_RUNS_UNITS)

# SHARED WITH THE TEST RUN
# With COV_FROM_TESTS=1 (as CI sets it) make test-top and make test-lb build
# and run the coverage binaries of the two top levels, and each test leaves
# its counts under COV_TEST_DATA. make coverage then builds and runs only the
# unit benches and takes the counts of the top-level tests that passed. Other
# targets keep the team's simulator unless the variable is set.
COV_TEST_DATA := $(COV_DIR)/tests

ifeq ($(COV_FROM_TESTS),1)
TOP_SIM  = $(call cov_sim,tb_lq)
TOP_OBJ := $(COV_DIR)/top
LB_SIM   = $(call cov_sim,tb_lb)
LB_OBJ  := $(COV_LB_OBJ)

COV_BUILDS := $(filter-out cov-build-top cov-build-lb,$(COV_BUILDS))
COV_RUNS    = $(COV_RUNS_UNITS)

test-top: export LDM_COV_DIR = $(abspath $(COV_TEST_DATA)/top)
test-lb: export LDM_COV_DIR = $(abspath $(COV_TEST_DATA)/lb)
test-top: cov-test-data-top
test-lb: cov-test-data-lb

.PHONY: cov-test-data-top cov-test-data-lb
cov-test-data-top cov-test-data-lb:
	@rm -rf $(COV_TEST_DATA)/$(@:cov-test-data-%=%)
	@mkdir -p $(COV_TEST_DATA)/$(@:cov-test-data-%=%)

cov_take_tests = dv/coverage/take_tests.sh $(COV_DIR)/run top $(COV_TOP_BIN) $(COV_TEST_DATA)/top $(TOP_DIR)/logs && \
  dv/coverage/take_tests.sh $(COV_DIR)/run lb $(COV_LB_BIN) $(COV_TEST_DATA)/lb $(LB_DIR)/logs
else
cov_take_tests = true
endif

# Runs that count for each build. The 8-byte read engine bench is the LB bus
# width, so it counts for both.
COV_LQ_LABELS := top gather_b4 gather_b8 topk pkt slot aes
COV_LB_LABELS := lb gather_b8 topk_lb pkt_lb slot_lb fp32 optf32 aes_lb

.PHONY: coverage coverage-build coverage-report $(COV_BUILDS)

coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j 5 coverage-build
	@dv/coverage/run_cov.sh $(COV_DIR)/run $(JOBS) $(COV_RUNS)
	@$(cov_take_tests)
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) coverage-report

coverage-build: $(COV_BUILDS)

cov-build-top:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_TOP_BIN) TOP_OBJ=$(COV_DIR)/top TOP_SIM='$(call cov_sim,tb_lq)'

cov-build-gather:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_GATHER_BIN) GATHER_TB_DIR=$(COV_DIR)/gather SIM_VERILATE='$(call cov_sim,tb_gather)'

cov-build-topk:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_TOPK_BIN) TOPK_TB_DIR=$(COV_DIR)/topk SIM_VERILATE='$(call cov_sim,tb_topk)'

cov-build-pkt:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_PKT_BIN) PKT_TB_DIR=$(COV_DIR)/pkt SIM_VERILATE='$(call cov_sim,tb_pkt)'

cov-build-slot:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_SLOT_BIN) SLOT_TB_DIR=$(COV_DIR)/slot SIM_VERILATE='$(call cov_sim,tb_slot)'

cov-build-lb:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) lb-build LB_OBJ=$(COV_LB_OBJ) LB_SIM='$(call cov_sim,tb_lb)'

cov-build-topk-lb:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_TOPK_LB_BIN) TOPK_LB_DIR=$(COV_DIR)/topk_lb SIM_VERILATE='$(call cov_sim,tb_topk)'

cov-build-pkt-lb:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_PKT_LB_BIN) PKT_LB_DIR=$(COV_DIR)/pkt_lb SIM_VERILATE='$(call cov_sim,tb_pkt)'

cov-build-slot-lb:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_SLOT_LB_BIN) SLOT_LB_DIR=$(COV_DIR)/slot_lb SIM_VERILATE='$(call cov_sim,tb_slot)'

cov-build-aes:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_AES_BIN) $(COV_AES_LB_BIN) AES_TB_DIR=$(COV_DIR)/aes SIM_VERILATE='$(call cov_sim,tb_aes)'

cov-build-fp32: fp32-vectors
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_FP32_BIN) FP32_TB_BIN=$(COV_FP32_BIN) SIM_VERILATE='$(call cov_sim,tb_fp32)'

cov-build-optf32: optf32-vectors
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) $(COV_OPTF32_BIN) OPTF32_TB_BIN=$(COV_OPTF32_BIN) SIM_VERILATE='$(call cov_sim,tb_optf32)'

# Rebuild when the dump module changes, which the bench rules do not list
$(COV_TOP_BIN) $(COV_GATHER_BIN) $(COV_TOPK_BIN) $(COV_PKT_BIN) $(COV_SLOT_BIN) $(COV_AES_BIN): $(COV_DUMP)
$(COV_LB_BIN) $(COV_TOPK_LB_BIN) $(COV_PKT_LB_BIN) $(COV_SLOT_LB_BIN) $(COV_FP32_BIN) $(COV_OPTF32_BIN) $(COV_AES_LB_BIN): $(COV_DUMP)

# Merge and report the data of the last run, each build on its own. Both
# reports are written before the verdict.
cov_report = $(PYTHON) dv/coverage/coverage.py --build $(1) --labels '$(2)' --plan-prefix '$(3)' \
	  --data $(COV_DIR)/run/points --out $(COV_DIR)/report/$(1) \
	  --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --merge-tool $(VERILATOR_COVERAGE) \
	  --plan $(COV_PLAN) --jobs $(COV_DIR)/run/jobs.txt $(4)

coverage-report:
	@status=0; \
	  $(call cov_report,lq,$(COV_LQ_LABELS),,$(LQ_RTL_F)) || status=1; \
	  $(call cov_report,lb,$(COV_LB_LABELS),LB ,$(LB_RTL_F)) || status=1; \
	  exit $$status
