GLS_DIR      := $(BUILD)/gls
GLS_OBJ      := $(GLS_DIR)/obj
GLS_BIN      := $(GLS_OBJ)/Vtb_lq_gls
GLS_ROUNDS   ?= 6
GLS_CELLS    := $(SG13G2)/sg13g2_stdcell/verilog/sg13g2_stdcell.v $(SG13G2)/sg13g2_stdcell/verilog/sg13g2_udp.v
GLS_SRAM     := $(SG13G2)/sg13g2_sram/verilog
GLS_MODELS   := $(GLS_DIR)/models.f

.PHONY: gls gls-round gls-x

# Every model is used in place from the PDK. The macro models are the ones the
# netlist instantiates, with the kit's functional view of the array.
$(GLS_MODELS): $(SYNTH_NETLIST)
	@test -n "$(PDK_ROOT)" || { echo "gls: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(@D)
	@rm -f $@.tmp
	@for file in $(GLS_CELLS) $(GLS_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	    $(GLS_SRAM)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
	    $(GLS_SRAM)/RM_IHPSG13_2P_core_behavioral_ideal.v \
	    $$(grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(SYNTH_NETLIST) | sort -u | sed 's|.*|$(GLS_SRAM)/&.v|'); do \
	  test -f $$file || { echo "gls: no simulation model $$file"; exit 1; }; \
	  echo $$file >> $@.tmp; \
	done
	@mv $@.tmp $@

# The top-level harness and model checks of the RTL tests, on the netlist
$(GLS_BIN): $(GLS_MODELS) $(SYNTH_NETLIST) dv/gls/tb_lq_gls.sv $(TOP_CPP) $(TOP_HDR)
	@mkdir -p $(GLS_OBJ)
	$(TOP_SIM) --cc --exe --build $(SIM_OPTS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_lq_gls \
	  --prefix Vtb_lq -Mdir $(GLS_OBJ) -o Vtb_lq_gls -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS "$(TOP_LDFLAGS)" \
	  +define+FUNCTIONAL -f $(GLS_MODELS) $(SYNTH_NETLIST) dv/gls/tb_lq_gls.sv $(abspath $(TOP_CPP)) \
	  > $(GLS_OBJ)/build.log 2>&1 || (tail -40 $(GLS_OBJ)/build.log; exit 1)

# Seeded rounds of GATHER, BACKWARD, UPDATE and SELECT_PACK
gls-round: $(GLS_BIN)
	@mkdir -p $(GLS_DIR)/logs
	@LDM_ROUNDS=$(GLS_ROUNDS) $(GLS_BIN) +test=rounds_short > $(GLS_DIR)/logs/rounds_short.log 2>&1; status=$$?; \
	  grep -h -E '^round ' $(GLS_DIR)/logs/rounds_short.log; \
	  line=$$(grep -h -E '^(PASS|FAIL) ' $(GLS_DIR)/logs/rounds_short.log | tail -1); \
	  if [ $$status -eq 0 ] && [ -n "$$line" ]; then echo "gls: $$line"; \
	  else echo "gls: FAIL rounds_short, exit status $$status (see $(GLS_DIR)/logs/rounds_short.log)"; exit 1; fi

# Four-state start from unknown state, every flop and RAM word unknown
gls-x: $(GLS_MODELS) $(SYNTH_NETLIST)
	@mkdir -p $(GLS_DIR)/logs
	@$(call sim_4state,tb_lq_xstart,+define+FUNCTIONAL -f $(GLS_MODELS) $(SYNTH_NETLIST) dv/gls/tb_lq_xstart.sv) \
	  > $(GLS_DIR)/logs/xstart.log 2>&1; status=$$?; \
	  grep -h -E '^(ERROR|Error|%Error)' $(GLS_DIR)/logs/xstart.log | head -10; \
	  line=$$(grep -h -E '^(PASS|FAIL) xstart' $(GLS_DIR)/logs/xstart.log | tail -1); \
	  if [ $$status -eq 0 ] && [ "$${line%% *}" = PASS ]; then echo "gls: $$line"; \
	  else echo "gls: $${line:-FAIL xstart, no result line}, exit status $$status (see $(GLS_DIR)/logs/xstart.log)"; exit 1; fi

gls: gls-round gls-x

# LB BUILD
# The same two runs on the netlist of make synth-lb, with the LB harness
GLS_LB_DIR    := $(BUILD)/gls_lb
GLS_LB_OBJ    := $(GLS_LB_DIR)/obj
GLS_LB_BIN    := $(GLS_LB_OBJ)/Vtb_lb_gls
GLS_LB_ROUNDS ?= 6
GLS_LB_MODELS := $(GLS_LB_DIR)/models.f

.PHONY: gls-lb gls-lb-round gls-lb-x

$(GLS_LB_MODELS): $(LB_SYNTH_NETLIST)
	@test -n "$(PDK_ROOT)" || { echo "gls-lb: PDK_ROOT is not set"; exit 1; }
	@mkdir -p $(@D)
	@rm -f $@.tmp
	@for file in $(GLS_CELLS) $(GLS_SRAM)/RM_IHPSG13_1P_core_behavioral_bm_bist.v \
	    $(GLS_SRAM)/RM_IHPSG13_2P_core_behavioral_bm_bist_ideal.v \
	    $(GLS_SRAM)/RM_IHPSG13_2P_core_behavioral_ideal.v \
	    $$(grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(LB_SYNTH_NETLIST) | sort -u | sed 's|.*|$(GLS_SRAM)/&.v|'); do \
	  test -f $$file || { echo "gls-lb: no simulation model $$file"; exit 1; }; \
	  echo $$file >> $@.tmp; \
	done
	@mv $@.tmp $@

$(GLS_LB_BIN): $(GLS_LB_MODELS) $(LB_SYNTH_NETLIST) dv/gls/tb_lb_gls.sv $(LB_CPP) $(LB_HDR)
	@mkdir -p $(GLS_LB_OBJ)
	$(LB_SIM) --cc --exe --build $(SIM_OPTS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_lb_gls \
	  --prefix Vtb_lb -Mdir $(GLS_LB_OBJ) -o Vtb_lb_gls -CFLAGS "$(LB_CFLAGS)" -LDFLAGS "-lz" \
	  +define+FUNCTIONAL -f $(GLS_LB_MODELS) $(LB_SYNTH_NETLIST) dv/gls/tb_lb_gls.sv $(abspath $(LB_CPP)) \
	  > $(GLS_LB_OBJ)/build.log 2>&1 || (tail -40 $(GLS_LB_OBJ)/build.log; exit 1)

# Seeded rounds of GATHER, BACKWARD with gradients from the stream, UPDATE and SELECT_PACK
gls-lb-round: $(GLS_LB_BIN)
	@mkdir -p $(GLS_LB_DIR)/logs
	@LDM_ROUNDS=$(GLS_LB_ROUNDS) $(GLS_LB_BIN) +test=rounds_short_lb > $(GLS_LB_DIR)/logs/rounds_short_lb.log 2>&1; status=$$?; \
	  grep -h -E '^round ' $(GLS_LB_DIR)/logs/rounds_short_lb.log; \
	  line=$$(grep -h -E '^(PASS|FAIL) ' $(GLS_LB_DIR)/logs/rounds_short_lb.log | tail -1); \
	  if [ $$status -eq 0 ] && [ "$${line%% *}" = PASS ]; then echo "gls-lb: $$line"; \
	  else echo "gls-lb: FAIL rounds_short_lb, exit status $$status (see $(GLS_LB_DIR)/logs/rounds_short_lb.log)"; exit 1; fi

# Four-state start from unknown state, every flop and RAM word unknown
gls-lb-x: $(GLS_LB_MODELS) $(LB_SYNTH_NETLIST)
	@mkdir -p $(GLS_LB_DIR)/logs
	@$(call sim_4state,tb_lb_xstart,+define+FUNCTIONAL -f $(GLS_LB_MODELS) $(LB_SYNTH_NETLIST) dv/gls/tb_lb_xstart.sv) \
	  > $(GLS_LB_DIR)/logs/xstart.log 2>&1; status=$$?; \
	  grep -h -E '^(ERROR|Error|%Error)' $(GLS_LB_DIR)/logs/xstart.log | head -10; \
	  line=$$(grep -h -E '^(PASS|FAIL) xstart' $(GLS_LB_DIR)/logs/xstart.log | tail -1); \
	  if [ $$status -eq 0 ] && [ "$${line%% *}" = PASS ]; then echo "gls-lb: $$line"; \
	  else echo "gls-lb: $${line:-FAIL xstart, no result line}, exit status $$status (see $(GLS_LB_DIR)/logs/xstart.log)"; exit 1; fi

gls-lb: gls-lb-round gls-lb-x

# POWER OF THE LB NETLIST
# The LB netlist with waveforms of two windows of power_windows_lb, one while
# a GATHER keeps the R channel busy and one of the idle engine, each priced at
# the typical corner from the standard-cell and macro Liberty files.
POWER_LB_DIR    := $(BUILD)/power_lb
POWER_LB_OBJ    := $(POWER_LB_DIR)/obj
POWER_LB_BIN    := $(POWER_LB_OBJ)/Vtb_lb_gls
POWER_CORNER    := typ_1p20V_25C
POWER_PERIOD_NS := 15.625
POWER_TARGET    := 3
POWER_SCOPE     := tb/tb_lb_gls/u_dut
POWER_LB_LIBS    = $(SG13G2)/sg13g2_stdcell/lib/sg13g2_stdcell_$(POWER_CORNER).lib \
                   $(shell grep -ho 'RM_IHPSG13_[0-9A-Za-z_]*' $(LB_SYNTH_NETLIST) 2>/dev/null | sort -u | \
                     sed 's|.*|$(SG13G2)/sg13g2_sram/lib/&_$(POWER_CORNER).lib|')

.PHONY: power-lb

$(POWER_LB_BIN): $(GLS_LB_MODELS) $(LB_SYNTH_NETLIST) dv/gls/tb_lb_gls.sv $(LB_CPP) $(LB_HDR)
	@mkdir -p $(POWER_LB_OBJ)
	$(LB_SIM) --cc --exe --build $(SIM_OPTS) $(TRACE_OPTS) -Wno-fatal -Wno-lint -Wno-style --top-module tb_lb_gls \
	  --prefix Vtb_lb -Mdir $(POWER_LB_OBJ) -o Vtb_lb_gls -CFLAGS "$(LB_CFLAGS)" -LDFLAGS "-lz" \
	  +define+FUNCTIONAL -f $(GLS_LB_MODELS) $(LB_SYNTH_NETLIST) dv/gls/tb_lb_gls.sv $(abspath $(LB_CPP)) \
	  > $(POWER_LB_OBJ)/build.log 2>&1 || (tail -40 $(POWER_LB_OBJ)/build.log; exit 1)

power-lb: $(POWER_LB_BIN)
	@rm -rf $(POWER_LB_DIR)/gather $(POWER_LB_DIR)/idle $(POWER_LB_DIR)/*.vcd $(POWER_LB_DIR)/*_breakdown.txt
	@mkdir -p $(POWER_LB_DIR)/gather $(POWER_LB_DIR)/idle
	@for lib in $(POWER_LB_LIBS); do test -f $$lib || { echo "power-lb: no Liberty file $$lib"; exit 1; }; done
	@LDM_POWER_GATHER_VCD=$(abspath $(POWER_LB_DIR))/gather.vcd LDM_POWER_IDLE_VCD=$(abspath $(POWER_LB_DIR))/idle.vcd \
	  $(POWER_LB_BIN) +test=power_windows_lb > $(POWER_LB_DIR)/windows.log 2>&1; status=$$?; \
	  grep -h -E '^(power window|  )' $(POWER_LB_DIR)/windows.log; \
	  line=$$(grep -h -E '^(PASS|FAIL) ' $(POWER_LB_DIR)/windows.log | tail -1); \
	  if [ $$status -ne 0 ] || [ "$${line%% *}" != PASS ]; then \
	    echo "power-lb: $${line:-FAIL power_windows_lb, no result line}, exit status $$status (see $(POWER_LB_DIR)/windows.log)"; exit 1; fi
	@for window in gather idle; do \
	  POWER_LIBS="$(POWER_LB_LIBS)" POWER_NETLIST=$(LB_SYNTH_NETLIST) POWER_TOP=$(LB_TOP) POWER_SDC=$(LB_SDC) \
	  POWER_SCOPE=$(POWER_SCOPE) POWER_VCD=$(abspath $(POWER_LB_DIR))/$$window.vcd POWER_OUT=$(POWER_LB_DIR)/$$window \
	    $(call power_run,dv/gls/power.tcl,$(POWER_LB_DIR)/$$window/power.log) || exit 1; \
	done
	@$(PYTHON) dv/gls/power_check.py $(POWER_LB_DIR)/windows.log $(POWER_PERIOD_NS) $(POWER_TARGET) \
	  $(POWER_LB_DIR)/gather $(abspath $(POWER_LB_DIR))/gather.vcd $(POWER_LB_DIR)/idle \
	  $(abspath $(POWER_LB_DIR))/idle.vcd $(POWER_LB_DIR)
