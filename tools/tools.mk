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

# ELABORATION
ELAB_DIR := $(BUILD)/elab

.PHONY: elab synth
elab:
	@mkdir -p $(ELAB_DIR)
	tools/elab.sh $(ELAB_DIR) $(LQ_TOP) $(LQ_RTL_F)

# SYNTHESIS
# PDK_ROOT comes from the environment and holds the ihp-sg13g2 PDK.
SYNTH_DIR := $(BUILD)/synth
SG13G2    := $(PDK_ROOT)/ihp-sg13g2/libs.ref

synth:
	@test -n "$(PDK_ROOT)" || { echo "synth: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	tools/synth.sh $(SYNTH_DIR) $(LQ_TOP) $(LQ_SYN_F) $(SDC) $(SG13G2)
