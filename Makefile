# Loudi-EMB build entry points. Tool commands live in tools/tools.mk.

BUILD ?= build
JOBS  ?= $(shell nproc 2>/dev/null || echo 2)

# SHIPPED BUILDS
LQ_TOP     := ldm_lq_top
LQ_RTL_F   := rtl/ldm_lq.f
LQ_SYN_F   := rtl/ldm_lq_syn.f
CHECKERS_F := dv/checkers/checkers.f
INCLUDE    := rtl/include

LB_TOP        := ldm_lb_top
LB_RTL_F      := rtl/ldm_lb.f
LB_SYN_F      := rtl/ldm_lb_syn.f
LB_CHECKERS_F := dv/checkers/checkers_lb.f

# LINT WAIVERS
VERILATOR_WAIVERS := rtl/lint/verilator.vlt
SLANG_WAIVERS     := rtl/lint/slang.args

# TEST FRAGMENTS
TEST_FRAGMENTS := dv/tb/tests.mk dv/tb_gather/tests.mk dv/tb_topk/tests.mk dv/tb_pkt/tests.mk dv/tb_slot/tests.mk dv/tb_fp32/tests.mk dv/tb_optf32/tests.mk dv/tb_dnl/tests.mk dv/tb_aes/tests.mk

# PROTOCOL MODELS
MODELS := ldm_rob ldm_rob_wide ldm_rob_oldrule ldm_slot ldm_slot_lb

SDC    := syn/ldm_lq.sdc
LB_SDC := syn/ldm_lb.sdc

# LAYOUT UNITS
# Both netlists are far past the size at which the layout runs whole, so every
# unit of each top is laid out alone, at the parameters that the table gives
# (syn/pnr/README.rst).
PNR_TABLE := syn/pnr/units.txt

.PHONY: all help lint lint-verilator lint-slang elab test test-fragments pydeps model synth gls gls-lb pnr pnr-lq pnr-lb pnr-eq pnr-table mutants coverage formal clean

all: lint elab test

help:
	@echo "make lint     Verilator -Wall and slang on the LQ and LB builds, the binary32 units and the AES pipeline, with checkers"
	@echo "make elab     design-rule elaboration of both builds (latches, loops, drivers)"
	@echo "make test     unit and top-level tests"
	@echo "make pydeps   Python packages of the tests, under $(BUILD)/pydeps"
	@echo "make model    Murphi protocol models (not in CI)"
	@echo "make synth    synthesis of $(LQ_TOP) with timing report (not in CI)"
	@echo "make synth-lb synthesis of $(LB_TOP) with timing report (not in CI)"
	@echo "make synth-fp32  synthesis of each binary32 unit, the LB pooling lane and optimizer units alone (not in CI)"
	@echo "make synth-aes  synthesis of the AES pipeline alone at BLOCK_CYCLES 2 (LQ) and 1 (LB) (not in CI)"
	@echo "make gls      rounds test and start from X on the synthesized netlist (not in CI)"
	@echo "make gls-lb   the same on the synthesized LB netlist (not in CI)"
	@echo "make power-lb idle and gather-heavy power of the synthesized LB netlist, and their ratio (not in CI)"
	@echo "make pnr      layout and equivalence of each unit of both builds, or UNIT=name alone (not in CI)"
	@echo "make pnr-lq, pnr-lb      the same for the units of one build (BUILD_NAME=lq or lb)"
	@echo "make pnr-eq   equivalence of the routed netlist of UNIT=name"
	@echo "make pnr-table  unit table of the layout against the elaborated tops (run by elab and pnr)"
	@echo "make opt-rate UPDATE cycles per row at dims 8 and 128, LQ then LB"
	@echo "make bw-lq, bw-lb        GATHER bus occupancy of each build"
	@echo "make stream-rate-lb      BACKWARD gradient stream rate and its stalls (LB)"
	@echo "make cost-lq, cost-lb    SELECT_PACK cost sweep, N from 1 to 2^20 (not in CI)"
	@echo "make merge-cost          MERGE cost sweep of both builds, or merge-cost-lq, merge-cost-lb alone (not in CI)"
	@echo "make rounds, rounds-lb   200 seeded rounds of every job (not in CI)"
	@echo "make regions-lq          two SELECT_PACK regions of 2^20 elements (not in CI)"
	@echo "make index-wrap          command and upload ring indices across 2^16, both builds (not in CI)"
	@echo "make mutants  one-line RTL faults from dv/mutants/mutants.tsv"
	@echo "make coverage line and branch coverage over every bench"
	@echo "make formal   proofs and bounded checks of the read and write engines, Q-channel, slot pipeline and LB adapters"

include tools/tools.mk
include dv/mutants/mutants.mk
include dv/coverage/coverage.mk
include formal/formal.mk

# LINT
lint: lint-verilator lint-slang lint-fp32 lint-aes

lint-verilator: $(VERILATOR_WAIVERS)
	$(VERILATOR) --lint-only -Wall -I$(INCLUDE) --top-module $(LQ_TOP) \
	  $(VERILATOR_WAIVERS) -f $(LQ_RTL_F) -f $(CHECKERS_F)
	$(VERILATOR) --lint-only -Wall -I$(INCLUDE) --top-module $(LB_TOP) \
	  $(VERILATOR_WAIVERS) -f $(LB_RTL_F) -f $(LB_CHECKERS_F)

lint-slang: $(SLANG_WAIVERS)
	$(SLANG) --top $(LQ_TOP) -I $(INCLUDE) -Wextra -Werror \
	  -f $(SLANG_WAIVERS) -f $(LQ_RTL_F) -f $(CHECKERS_F)
	$(SLANG) --top $(LB_TOP) -I $(INCLUDE) -Wextra -Werror \
	  -f $(SLANG_WAIVERS) -f $(LB_RTL_F) -f $(LB_CHECKERS_F)

# The AES pipeline is not instantiated yet, so the builds above skip it. It
# is linted alone with its checker at each build's BLOCK_CYCLES.
AES_RTL_F := rtl/ldm_aes.f

.PHONY: lint-aes
lint-aes: $(VERILATOR_WAIVERS) $(SLANG_WAIVERS)
	@for cycles in 1 2; do \
	  echo "lint ldm_aes BLOCK_CYCLES=$$cycles"; \
	  $(VERILATOR) --lint-only -Wall -I$(INCLUDE) --top-module ldm_aes -GBLOCK_CYCLES=$$cycles \
	    $(VERILATOR_WAIVERS) -f $(AES_RTL_F) dv/checkers/ldm_aes_chk.sv || exit 1; \
	  $(SLANG) --top ldm_aes -G BLOCK_CYCLES=$$cycles -I $(INCLUDE) -Wextra -Werror -q \
	    -f $(SLANG_WAIVERS) -f $(AES_RTL_F) dv/checkers/ldm_aes_chk.sv || exit 1; \
	done

# LAYOUT UNIT TABLE
# Each row of the unit table must give its unit exactly the parameters that the
# elaborated top of its build gives it, and the top-level port groups of the
# unit constraints must match the tops' wiring and constraints. The layout and
# the elaboration step run this check first. Each run has a work folder of its own, because two layout
# runs of one build folder may start it at the same time.
PNR_TABLE_DIR := $(BUILD)/pnr/table

.PHONY: pnr-table
pnr-table: $(PNR_TABLE)
	@mkdir -p $(PNR_TABLE_DIR)
	work=$$(mktemp -d $(PNR_TABLE_DIR)/run.XXXXXX) && \
	  $(PYTHON) syn/pnr/check_units.py --table $(PNR_TABLE) --include $(INCLUDE) \
	  --build lq $(LQ_TOP) $(LQ_SYN_F) $(SDC) --build lb $(LB_TOP) $(LB_SYN_F) $(LB_SDC) \
	  --unit-sdc syn/pnr/unit.sdc \
	  --glue ldm_core --glue ldm_reset_sync --slang $(SLANG) \
	  --work $$work --jobs $(JOBS); status=$$?; \
	  if [ $$status -eq 0 ]; then rm -rf $$work; fi; exit $$status

elab pnr pnr-eq: pnr-table

# PYTHON PACKAGES
# Pinned in dv/requirements.txt and installed under the build tree with no
# cache, so a test run needs nothing from HOME.
PYDEPS_DIR   := $(BUILD)/pydeps
PYDEPS_STAMP := $(PYDEPS_DIR)/installed.txt
PYDEPS_ENV   := PYTHONPATH=$(abspath $(PYDEPS_DIR))

pydeps: $(PYDEPS_STAMP)

$(PYDEPS_STAMP): dv/requirements.txt
	rm -rf $(PYDEPS_DIR)
	$(PYTHON) -m pip install --no-cache-dir --disable-pip-version-check --no-input \
	  --target $(PYDEPS_DIR) -r dv/requirements.txt
	$(PYDEPS_ENV) $(PYTHON) -c "import numpy, ml_dtypes, softfloatpy"
	cp dv/requirements.txt $@

# TESTS
-include $(TEST_FRAGMENTS)
include dv/gls/gls.mk

test: test-fragments
	$(MAKE) --no-print-directory test-merge-model test-aes-model test-noise-model test-top test-gather test-topk test-topk-lb test-pkt test-pkt-lb test-dnl test-dnl-lb test-aes test-slot test-fp32 test-optf32 test-lb

test-fragments:
	@missing=0; for f in $(TEST_FRAGMENTS); do \
	  if [ ! -f $$f ]; then echo "missing test fragment $$f"; missing=1; fi; \
	done; exit $$missing

# PROTOCOL MODELS
# The old-rule run must end in the deadlock that the shared-slot rule removes.
# The wide run checks the same rule with more slots and requests.
MODEL_DIR := $(BUILD)/model
model_expect = $(if $(filter ldm_rob_oldrule,$(1)),deadlock,pass)

model: $(foreach m,$(MODELS),$(MODEL_DIR)/$(m).result)
	@cat $^

$(MODEL_DIR)/ldm_rob.m: model/ldm_rob.m
	@mkdir -p $(@D)
	cp $< $@

$(MODEL_DIR)/ldm_slot.m: model/ldm_slot.m
	@mkdir -p $(@D)
	cp $< $@

# The LB run has the three adder stages of the binary32 lanes, and one
# lookup less to stay within the time limit.
$(MODEL_DIR)/ldm_slot_lb.m: model/ldm_slot.m
	@mkdir -p $(@D)
	sed -E -e 's/^(  ADD_STAGES:) 2;/\1 3;/' -e 's/^(  NLOOK:) 6;.*$$/\1 5;/' $< >$@
	grep -q '^  ADD_STAGES: 3;' $@
	grep -q '^  NLOOK: 5;' $@

$(MODEL_DIR)/ldm_rob_oldrule.m: model/ldm_rob.m
	@mkdir -p $(@D)
	sed -E 's/^(  OLD_RULE:) false;/\1 true;/' $< >$@
	grep -q '^  OLD_RULE: true;' $@

$(MODEL_DIR)/ldm_rob_wide.m: model/ldm_rob.m
	@mkdir -p $(@D)
	sed -E -e 's/^(  NSLOT:) 2;/\1 4;/' -e 's/^(  NREQ:) 2;/\1 3;/' \
	  -e 's/^(  MAXVER:) 2;/\1 3;/' $< >$@
	grep -q '^  NSLOT: 4;' $@
	grep -q '^  NREQ: 3;' $@

$(MODEL_DIR)/%.c: $(MODEL_DIR)/%.m
	$(RUMUR) --output $@ $<

$(MODEL_DIR)/%.bin: $(MODEL_DIR)/%.c
	$(CC) -std=c11 -O2 -mcx16 -o $@ $< -lpthread

$(MODEL_DIR)/%.result: $(MODEL_DIR)/%.bin model/run_model.sh
	@rm -f $@.fail
	model/run_model.sh $< $@ $(call model_expect,$*)

# Keep the generated models and verifiers between runs
.SECONDARY:

clean:
	rm -rf $(BUILD)
