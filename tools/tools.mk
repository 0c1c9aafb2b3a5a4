# Commands of the team's tools and of the open ones. The Makefile includes this file.

VERILATOR ?= verilator
SLANG     ?= slang
RUMUR     ?= rumur
CC        ?= gcc
PYTHON    ?= python3

# SIMULATION
# Both take Verilator's options and the same C++ harness. SIM_VERILATE is the
# team's simulator and runs the tests. VERILATOR runs the coverage build,
# because the team's simulator counts no lines or branches.
SIM_VERILATE := poppy verilate
SIM_OPTS     := -I$(INCLUDE) --assert -j $(JOBS) --x-assign unique --x-initial unique
COV_OPTS     := --coverage-line --coverage-user

# sim_4state runs top $(1) from the files and options $(2) in four states,
# with the cells' timing paths and checks off.
sim_4state = poppy sim -nospecify $(2) --top $(1)

# elab_4state elaborates the same without running it, so that a source error
# is told apart from a failing run.
elab_4state = poppy elab -nospecify $(2) --top $(1)

# TRACE_OPTS adds waveform output to a build of SIM_VERILATE. The netlist names
# most of its nets with a leading underscore, which are not traced otherwise.
TRACE_OPTS := --trace --trace-underscore

# POWER
# power_run runs the power script $(1), which holds OpenSTA's commands, in the
# layout tool, with its log in $(2).
power_run = tools/power.sh $(1) $(2)

# ELABORATION
ELAB_DIR := $(BUILD)/elab

.PHONY: elab synth
elab:
	@mkdir -p $(ELAB_DIR) $(ELAB_DIR)/lb
	tools/elab.sh $(ELAB_DIR) $(LQ_TOP) $(LQ_RTL_F)
	tools/elab.sh $(ELAB_DIR)/lb $(LB_TOP) $(LB_RTL_F)

# SYNTHESIS
# PDK_ROOT comes from the environment and holds the ihp-sg13g2 PDK.
SYNTH_DIR := $(BUILD)/synth
SG13G2    := $(PDK_ROOT)/ihp-sg13g2/libs.ref

synth:
	@test -n "$(PDK_ROOT)" || { echo "synth: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	tools/synth.sh $(SYNTH_DIR) $(LQ_TOP) $(LQ_SYN_F) $(SDC) $(SG13G2)

# SYNTHESIS OF THE LB BUILD
LB_SYNTH_DIR := $(BUILD)/synth_lb

.PHONY: synth-lb
synth-lb:
	@test -n "$(PDK_ROOT)" || { echo "synth-lb: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(LB_SYNTH_DIR)
	tools/synth.sh $(LB_SYNTH_DIR) $(LB_TOP) $(LB_SYN_F) $(LB_SDC) $(SG13G2)

# SYNTHESIS OF THE BINARY32 UNITS
# Each unit, and the LB pooling lane and optimizer units built on them, alone
# at the slow corner.
# The target fails on a missing report or a negative worst slack.
FP32_SYNTH_DIR  := $(BUILD)/synth_fp32
FP32_SYNTH_TOPS := ldm_fp32_add ldm_fp32_mul ldm_bf16_round ldm_pool_lane_bf16 \
                   ldm_opt_lane_bf16 ldm_opt_sumsq_f32 ldm_opt_param_f32 ldm_opt_rsqrt_f32
FP32_SYNTH_LIST := $(FP32_SYNTH_DIR)/units.f

.PHONY: synth-fp32
synth-fp32:
	@test -n "$(PDK_ROOT)" || { echo "synth-fp32: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(FP32_SYNTH_DIR)
	@{ cat rtl/ldm_fp32.f; echo rtl/wrap/ldm_ram_2p.v; echo rtl/core/ldm_pool_lane_bf16.v; } > $(FP32_SYNTH_LIST)
	@for top in $(FP32_SYNTH_TOPS); do \
	  mkdir -p $(FP32_SYNTH_DIR)/$$top; \
	  JOBS=$(JOBS) tools/synth.sh $(FP32_SYNTH_DIR)/$$top $$top $(FP32_SYNTH_LIST) syn/ldm_fp32.sdc $(SG13G2) || exit 1; \
	done
	@status=0; for top in $(FP32_SYNTH_TOPS); do \
	  report=$(FP32_SYNTH_DIR)/$$top/results.rpt; \
	  slack=$$(sed -n 's/^worst slack //p' $$report 2>/dev/null); \
	  cells=$$(sed -n 's/^cells //p' $$report 2>/dev/null); \
	  if [ -z "$$slack" ]; then echo "$$top: no worst slack in $$report"; status=1; continue; fi; \
	  echo "$$top: worst slack $$slack ns, $$cells cells"; \
	  case $$slack in -*) status=1;; esac; \
	done; exit $$status

# SYNTHESIS OF THE AES PIPELINE
# The pipeline alone at the slow corner, once at each build's BLOCK_CYCLES
# (2 in LQ, 1 in LB). The target fails on a missing report or a negative
# worst slack.
AES_SYNTH_DIR  := $(BUILD)/synth_aes
AES_SYNTH_LIST := rtl/ldm_aes.f
AES_SYNTH_RUNS := lq:2 lb:1

.PHONY: synth-aes
synth-aes:
	@test -n "$(PDK_ROOT)" || { echo "synth-aes: PDK_ROOT is not set"; exit 1; }
	@for run in $(AES_SYNTH_RUNS); do \
	  build=$${run%%:*}; cycles=$${run##*:}; \
	  mkdir -p $(AES_SYNTH_DIR)/$$build; \
	  SYNTH_PARAMS="BLOCK_CYCLES=$$cycles" JOBS=$(JOBS) tools/synth.sh $(AES_SYNTH_DIR)/$$build ldm_aes \
	    $(AES_SYNTH_LIST) syn/ldm_aes.sdc $(SG13G2) || exit 1; \
	done
	@status=0; for run in $(AES_SYNTH_RUNS); do \
	  build=$${run%%:*}; cycles=$${run##*:}; \
	  report=$(AES_SYNTH_DIR)/$$build/results.rpt; \
	  slack=$$(sed -n 's/^worst slack //p' $$report 2>/dev/null); \
	  cells=$$(sed -n 's/^cells //p' $$report 2>/dev/null); \
	  if [ -z "$$slack" ]; then echo "ldm_aes $$build: no worst slack in $$report"; status=1; continue; fi; \
	  echo "ldm_aes $$build (BLOCK_CYCLES=$$cycles): worst slack $$slack ns, $$cells cells"; \
	  case $$slack in -*) status=1;; esac; \
	done; exit $$status

# The netlist of make synth, rebuilt when a source of the synthesis list changes
SYNTH_NETLIST := $(SYNTH_DIR)/$(LQ_TOP).v
SYNTH_SOURCES := $(filter %.v %.vh,$(shell cat $(LQ_SYN_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)

$(SYNTH_NETLIST): $(LQ_SYN_F) $(SYNTH_SOURCES) $(SDC) tools/synth.sh tools/synth.tcl
	@$(MAKE) --no-print-directory synth

# The same for the netlist of make synth-lb
LB_SYNTH_NETLIST := $(LB_SYNTH_DIR)/$(LB_TOP).v
LB_SYNTH_SOURCES := $(filter %.v %.vh,$(shell cat $(LB_SYN_F) 2>/dev/null)) $(wildcard $(INCLUDE)/*.vh)

$(LB_SYNTH_NETLIST): $(LB_SYN_F) $(LB_SYNTH_SOURCES) $(LB_SDC) tools/synth.sh tools/synth.tcl
	@$(MAKE) --no-print-directory synth-lb

# LAYOUT
# make pnr lays out every unit of the builds in BUILD_NAME (both by default)
# that the unit table lists, or UNIT alone. Each unit is synthesized at its
# build's parameters, routed by laypnr under OpenROAD-flow-scripts, checked
# against its reports and proved equal to its RTL. FLOW_HOME holds the flow.
# LQ units land in $(PNR_DIR)/UNIT and LB units in $(PNR_DIR)/lb/UNIT.
PNR_DIR    := $(BUILD)/pnr
BUILD_NAME ?= lq lb

pnr_out = case $$build in lq) dir=$(PNR_DIR)/$$unit;; lb) dir=$(PNR_DIR)/lb/$$unit;; \
  *) echo "pnr: unknown build '$$build'"; exit 1;; esac

.PHONY: pnr pnr-lq pnr-lb pnr-eq
pnr:
	@test -n "$(PDK_ROOT)" || { echo "pnr: PDK_ROOT is not set"; exit 1; }
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@test -f "$(PNR_TABLE)" || { echo "pnr: no unit table $(PNR_TABLE)"; exit 1; }
	@failed=""; ran=0; \
	for build in $(BUILD_NAME); do \
	  units=$$(awk -v build=$$build -v unit="$(UNIT)" \
	    '$$1 == build && (unit == "" || $$2 == unit) { print $$2 }' $(PNR_TABLE)); \
	  for unit in $$units; do \
	    $(pnr_out); \
	    mkdir -p $$dir; ran=$$((ran + 1)); \
	    tools/pnr.sh all $$build $$unit $$dir || failed="$$failed $$build/$$unit"; \
	  done; \
	done; \
	if [ $$ran -eq 0 ]; then echo "pnr: no unit $(UNIT) in the builds $(BUILD_NAME)"; exit 1; fi; \
	if [ -n "$$failed" ]; then echo "pnr: failed:$$failed"; exit 1; fi; \
	echo "pnr: every unit passed ($$ran)"

pnr-lq pnr-lb:
	@$(MAKE) --no-print-directory pnr BUILD_NAME=$(@:pnr-%=%)

pnr-eq:
	@test -n "$(UNIT)" || { echo "pnr-eq: name the unit with UNIT="; exit 1; }
	@status=0; ran=0; \
	for build in $(BUILD_NAME); do \
	  unit=$(UNIT); $(pnr_out); \
	  [ -d $$dir/flow ] || continue; ran=$$((ran + 1)); \
	  tools/pnr.sh eq $$build $$unit $$dir || status=1; \
	done; \
	if [ $$ran -eq 0 ]; then echo "pnr-eq: no layout of $(UNIT) in the builds $(BUILD_NAME)"; exit 1; fi; \
	exit $$status
