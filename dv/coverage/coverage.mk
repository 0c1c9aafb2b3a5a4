# Line and branch coverage of the RTL over every testbench, on the open simulator

COV_DIR     := $(BUILD)/cov
COV_TARGET  := 90
COV_EXCLUDE := dv/coverage/exclusions.txt
COV_PLAN    := doc/test_plan.rst
COV_DUMP    := dv/coverage/ldm_cov_dump.sv dv/coverage/ldm_cov_dump.cpp
VERILATOR_COVERAGE ?= $(VERILATOR)_coverage
COV_BUILDS  := cov-build-top cov-build-gather cov-build-topk cov-build-pkt cov-build-slot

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

# Seeds as each bench runs its own tests
COV_RUNS := top:$(COV_TOP_BIN) \
            gather_b4:$(word 1,$(COV_GATHER_BIN)):+seed=1 \
            gather_b8:$(word 2,$(COV_GATHER_BIN)):+seed=1 \
            topk:$(COV_TOPK_BIN):+seed=1 \
            pkt:$(COV_PKT_BIN):+seed=1 \
            slot:$(COV_SLOT_BIN):+seed=1

.PHONY: coverage coverage-build coverage-report $(COV_BUILDS)

coverage:
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j 5 coverage-build
	@dv/coverage/run_cov.sh $(COV_DIR)/run $(JOBS) $(COV_RUNS)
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

# Rebuild when the dump module changes, which the bench rules do not list
$(COV_TOP_BIN) $(COV_GATHER_BIN) $(COV_TOPK_BIN) $(COV_PKT_BIN) $(COV_SLOT_BIN): $(COV_DUMP)

# Merge and report the data of the last run
coverage-report:
	@$(PYTHON) dv/coverage/coverage.py --data $(COV_DIR)/run/points --out $(COV_DIR)/report \
	  --exclude $(COV_EXCLUDE) --target $(COV_TARGET) --merge-tool $(VERILATOR_COVERAGE) \
	  --plan $(COV_PLAN) --jobs $(COV_DIR)/run/jobs.txt $(LQ_RTL_F)
