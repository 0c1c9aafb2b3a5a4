# Formal proofs of the read engine, the write engine's hazard table, the
# Q-channel, the slot pipeline and the LB bus and stream adapters. Each task
# runs in its own work folder, and the tasks run in parallel.

ifndef FORMAL_MK
FORMAL_MK := 1

SBY ?= sby

# Every task has a wall-clock limit in seconds. A task that reaches it leaves
# no PASS file, so it fails like an undecided proof.
FORMAL_TIMEOUT ?= 900
FORMAL_SBY = timeout -k 20 $(FORMAL_TIMEOUT) $(SBY)

FORMAL_DIR    := $(BUILD)/formal
FORMAL_GATHER := ids hazard beats count order slots words reach \
  lb_ids lb_hazard lb_beats lb_count lb_order lb_slots lb_words lb_reach
FORMAL_WR     := writes bursts
FORMAL_QCH    := qchannel reach qchannel_lb reach_lb
FORMAL_GACC   := interlock order interlock_lb order_lb reach reach_lb

GATHER_FV_SRC := formal/ldm_gather.sby formal/ldm_gather_fv.sv formal/ldm_macro_2p_256x32.v rtl/wrap/ldm_ram_2p.v \
  rtl/core/ldm_gather.v rtl/core/ldm_gather_req.v rtl/core/ldm_gather_align.v
WR_FV_SRC     := formal/ldm_wr.sby formal/ldm_wr_fv.sv rtl/wrap/ldm_fifo.v rtl/core/ldm_wr.v
QCH_FV_SRC    := formal/ldm_qchannel.sby formal/ldm_qchannel_fv.sv formal/ldm_clk_gate_fv.v \
  rtl/wrap/ldm_sync.v rtl/wrap/ldm_fifo.v rtl/core/ldm_cmd.v rtl/core/ldm_cmd_check.v \
  rtl/core/ldm_cmd_fence.v rtl/core/ldm_cmd_fetch.v rtl/core/ldm_cmd_report.v rtl/core/ldm_pwr.v
GACC_FV_SRC   := formal/ldm_gacc.sby formal/ldm_gacc_fv.sv formal/ldm_macro_2p_1024x32.v \
  rtl/wrap/ldm_fifo.v rtl/wrap/ldm_ram_2p.v rtl/core/ldm_mul16.v rtl/core/ldm_idx_fifo.v \
  rtl/core/ldm_gacc.v rtl/core/ldm_gacc_fetch.v rtl/core/ldm_gacc_lane_i16.v \
  rtl/core/ldm_gacc_stream.v rtl/core/ldm_gacc_lane_f32.v rtl/core/ldm_fp32_add.v \
  rtl/core/ldm_fp32_mul.v rtl/core/ldm_rb_table.v

FORMAL_RESULTS := $(FORMAL_GATHER:%=$(FORMAL_DIR)/gather_%.result) \
  $(FORMAL_WR:%=$(FORMAL_DIR)/wr_%.result) $(FORMAL_QCH:%=$(FORMAL_DIR)/qchannel_%.result) \
  $(FORMAL_GACC:%=$(FORMAL_DIR)/gacc_%.result)

# LB BUS AND STREAM ADAPTERS
FORMAL_SKID := beats
FORMAL_AXIS := packets reach
FORMAL_AXI  := read write worder reach
SKID_FV_SRC := formal/ldm_skid_buffer.sby formal/ldm_skid_buffer_fv.sv rtl/lb/ldm_skid_buffer.v
AXIS_FV_SRC := formal/ldm_axis_out.sby formal/ldm_axis_out_fv.sv rtl/lb/ldm_axis_out.v
AXI_FV_SRC  := formal/ldm_axi_mst.sby formal/ldm_axi_mst_fv.sv rtl/lb/ldm_skid_buffer.v rtl/lb/ldm_axi_mst.v

FORMAL_RESULTS += $(FORMAL_SKID:%=$(FORMAL_DIR)/skid_%.result) \
  $(FORMAL_AXIS:%=$(FORMAL_DIR)/axis_out_%.result) $(FORMAL_AXI:%=$(FORMAL_DIR)/axi_mst_%.result)

.PHONY: formal formal-runs

formal:
	$(MAKE) --no-print-directory -j$(JOBS) -f $(firstword $(MAKEFILE_LIST)) -f formal/formal.mk \
	  formal-runs
	@cat $(FORMAL_RESULTS)

formal-runs: $(FORMAL_RESULTS)

# sby leaves a file named after the outcome in the work folder, and only
# PASS counts.
$(FORMAL_DIR)/gather_%.result: $(GATHER_FV_SRC)
	@mkdir -p $(FORMAL_DIR)
	cd formal && $(FORMAL_SBY) -f -d $(abspath $(FORMAL_DIR))/gather_$* ldm_gather.sby $* \
	  >$(abspath $(FORMAL_DIR))/gather_$*.log 2>&1 || \
	  echo "exit $$? (124 is the time limit)" >>$(abspath $(FORMAL_DIR))/gather_$*.log
	@test -f $(FORMAL_DIR)/gather_$*/PASS || { tail -n 20 $(FORMAL_DIR)/gather_$*.log; \
	  echo "gather $*: FAIL"; exit 1; }
	@echo "gather $*: PASS" >$@

$(FORMAL_DIR)/wr_%.result: $(WR_FV_SRC)
	@mkdir -p $(FORMAL_DIR)
	cd formal && $(FORMAL_SBY) -f -d $(abspath $(FORMAL_DIR))/wr_$* ldm_wr.sby $* \
	  >$(abspath $(FORMAL_DIR))/wr_$*.log 2>&1 || \
	  echo "exit $$? (124 is the time limit)" >>$(abspath $(FORMAL_DIR))/wr_$*.log
	@test -f $(FORMAL_DIR)/wr_$*/PASS || { tail -n 20 $(FORMAL_DIR)/wr_$*.log; \
	  echo "wr $*: FAIL"; exit 1; }
	@echo "wr $*: PASS" >$@

$(FORMAL_DIR)/qchannel_%.result: $(QCH_FV_SRC)
	@mkdir -p $(FORMAL_DIR)
	cd formal && $(FORMAL_SBY) -f -d $(abspath $(FORMAL_DIR))/qchannel_$* ldm_qchannel.sby $* \
	  >$(abspath $(FORMAL_DIR))/qchannel_$*.log 2>&1 || \
	  echo "exit $$? (124 is the time limit)" >>$(abspath $(FORMAL_DIR))/qchannel_$*.log
	@test -f $(FORMAL_DIR)/qchannel_$*/PASS || { tail -n 20 $(FORMAL_DIR)/qchannel_$*.log; \
	  echo "qchannel $*: FAIL"; exit 1; }
	@echo "qchannel $*: PASS" >$@

$(FORMAL_DIR)/gacc_%.result: $(GACC_FV_SRC)
	@mkdir -p $(FORMAL_DIR)
	cd formal && $(FORMAL_SBY) -f -d $(abspath $(FORMAL_DIR))/gacc_$* ldm_gacc.sby $* \
	  >$(abspath $(FORMAL_DIR))/gacc_$*.log 2>&1 || \
	  echo "exit $$? (124 is the time limit)" >>$(abspath $(FORMAL_DIR))/gacc_$*.log
	@test -f $(FORMAL_DIR)/gacc_$*/PASS || { tail -n 20 $(FORMAL_DIR)/gacc_$*.log; \
	  echo "gacc $*: FAIL"; exit 1; }
	@echo "gacc $*: PASS" >$@

$(FORMAL_DIR)/skid_%.result: $(SKID_FV_SRC)
	@mkdir -p $(FORMAL_DIR)
	cd formal && $(FORMAL_SBY) -f -d $(abspath $(FORMAL_DIR))/skid_$* ldm_skid_buffer.sby $* \
	  >$(abspath $(FORMAL_DIR))/skid_$*.log 2>&1 || \
	  echo "exit $$? (124 is the time limit)" >>$(abspath $(FORMAL_DIR))/skid_$*.log
	@test -f $(FORMAL_DIR)/skid_$*/PASS || { tail -n 20 $(FORMAL_DIR)/skid_$*.log; \
	  echo "skid $*: FAIL"; exit 1; }
	@echo "skid $*: PASS" >$@

$(FORMAL_DIR)/axis_out_%.result: $(AXIS_FV_SRC)
	@mkdir -p $(FORMAL_DIR)
	cd formal && $(FORMAL_SBY) -f -d $(abspath $(FORMAL_DIR))/axis_out_$* ldm_axis_out.sby $* \
	  >$(abspath $(FORMAL_DIR))/axis_out_$*.log 2>&1 || \
	  echo "exit $$? (124 is the time limit)" >>$(abspath $(FORMAL_DIR))/axis_out_$*.log
	@test -f $(FORMAL_DIR)/axis_out_$*/PASS || { tail -n 20 $(FORMAL_DIR)/axis_out_$*.log; \
	  echo "axis_out $*: FAIL"; exit 1; }
	@echo "axis_out $*: PASS" >$@

$(FORMAL_DIR)/axi_mst_%.result: $(AXI_FV_SRC)
	@mkdir -p $(FORMAL_DIR)
	cd formal && $(FORMAL_SBY) -f -d $(abspath $(FORMAL_DIR))/axi_mst_$* ldm_axi_mst.sby $* \
	  >$(abspath $(FORMAL_DIR))/axi_mst_$*.log 2>&1 || \
	  echo "exit $$? (124 is the time limit)" >>$(abspath $(FORMAL_DIR))/axi_mst_$*.log
	@test -f $(FORMAL_DIR)/axi_mst_$*/PASS || { tail -n 20 $(FORMAL_DIR)/axi_mst_$*.log; \
	  echo "axi_mst $*: FAIL"; exit 1; }
	@echo "axi_mst $*: PASS" >$@

endif
