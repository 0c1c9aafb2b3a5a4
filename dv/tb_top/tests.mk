
TOP_DIR     := $(BUILD)/top
TOP_SIM     ?= $(SIM_VERILATE)
TOP_OBJ     ?= $(TOP_DIR)/obj
TOP_BIN     := $(TOP_OBJ)/Vtb_lq
TOP_TESTS   ?= all
TOP_PARALLEL ?= $(JOBS)
TOP_KNOWN   := dv/tb_top/known_issues.txt
TOP_CHECKERS_F ?= $(CHECKERS_F)
TOP_CPP     := $(wildcard dv/tb_top/*.cpp) dv/model/ldm_model.cpp dv/model/ldm_select.cpp \
               dv/model/ldm_train.cpp dv/model/ldm_unpack.cpp dv/common/ahb_slave.cpp
TOP_HDR     := $(wildcard dv/tb_top/*.h dv/model/*.h dv/common/*.h)
TOP_RTL     := $(filter %.v %.sv %.vh,$(shell cat $(LQ_RTL_F) $(TOP_CHECKERS_F) 2>/dev/null)) \
               $(wildcard $(INCLUDE)/*.vh)
TOP_CFLAGS  := -std=c++17 -O2 -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/dv/tb_top

TOP_LDFLAGS := -lz

.PHONY: test-top test-top-verilator test-top-nochk bw-lq cost-lq rounds regions-lq opt-rate top-build top-trace

top-build: $(TOP_BIN)

$(TOP_BIN): dv/tb_top/tb_lq.sv $(TOP_CPP) $(TOP_HDR) $(LQ_RTL_F) $(TOP_CHECKERS_F) $(TOP_RTL)
	@mkdir -p $(TOP_OBJ)
	$(TOP_SIM) --cc --exe --build $(SIM_OPTS) -Wno-fatal --top-module tb_lq \
	  -Mdir $(TOP_OBJ) -o Vtb_lq -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS "$(TOP_LDFLAGS)" \
	  -f $(LQ_RTL_F) -f $(TOP_CHECKERS_F) dv/tb_top/tb_lq.sv $(abspath $(TOP_CPP)) \
	  > $(TOP_OBJ)/build.log 2>&1 || (tail -40 $(TOP_OBJ)/build.log; exit 1)

# Every test, or the ones named in TOP_TESTS (make test-top TOP_TESTS="gather_sum fence_timeout")
test-top: $(TOP_BIN)
	@dv/tb_top/run_tests.sh $(TOP_BIN) $(TOP_KNOWN) $(TOP_DIR)/logs $(TOP_PARALLEL) $(TOP_TESTS)

# The same tests on the open simulator, which also serves the coverage build
test-top-verilator:
	@$(MAKE) --no-print-directory test-top TOP_SIM='$(VERILATOR)' TOP_OBJ=$(TOP_DIR)/verilator

# The same tests without the bound checkers, to tell a checker's report from a
# difference against the model
test-top-nochk:
	@$(MAKE) --no-print-directory test-top TOP_CHECKERS_F=dv/tb_top/no_checkers.f TOP_OBJ=$(TOP_DIR)/nochk

bw-lq: $(TOP_BIN)
	@mkdir -p $(TOP_DIR)/logs
	@$(TOP_BIN) +test=bw_lq > $(TOP_DIR)/logs/bw_lq.log 2>&1; status=$$?; \
	  grep -h '^LQ gather AHB data-phase occupancy' $(TOP_DIR)/logs/bw_lq.log || \
	    echo "LQ gather AHB data-phase occupancy: not measured (see $(TOP_DIR)/logs/bw_lq.log)"; \
	  exit $$status

# UPDATE cycles per row at dims 8 and 128, SGD and Adagrad, 256 rows each,
# on LQ and then on LB. test-top runs the LQ test on one slot-buffer window
# per point.
opt-rate: $(TOP_BIN)
	@mkdir -p $(TOP_DIR)/logs
	@LDM_RATE=full $(TOP_BIN) +test=update_rate > $(TOP_DIR)/logs/opt_rate.log 2>&1; status=$$?; \
	  count=$$(grep -c '^LQ UPDATE rate: dim' $(TOP_DIR)/logs/opt_rate.log); \
	  grep -h '^LQ UPDATE rate: dim' $(TOP_DIR)/logs/opt_rate.log; \
	  [ "$$count" -eq 4 ] || { echo "LQ UPDATE rate: $$count of 4 points measured (see $(TOP_DIR)/logs/opt_rate.log)"; status=1; }; \
	  tail -1 $(TOP_DIR)/logs/opt_rate.log; \
	  $(MAKE) --no-print-directory opt-rate-lb || status=1; \
	  exit $$status

# Selection cost sweep, N from 1 to 2^20. The large points run only here,
# each point in a process of its own, JOBS at a time.
COST_LQ_POINTS := 1:1 8:2 64:8 1000:16 1000:1000 8192:2048 65536:16 65536:16384 1048576:16 1048576:16384
cost-lq: $(TOP_BIN)
	@rm -rf $(TOP_DIR)/logs/cost_lq && mkdir -p $(TOP_DIR)/logs/cost_lq
	@printf '%s\n' $(COST_LQ_POINTS) | xargs -P $(JOBS) -I{} sh -c \
	  'LDM_COST_POINTS=full LDM_COST_POINT={} $(TOP_BIN) +test=select_cost > $(TOP_DIR)/logs/cost_lq/point_{}.log 2>&1'; \
	  status=$$?; \
	  for point in $(COST_LQ_POINTS); do \
	    log=$(TOP_DIR)/logs/cost_lq/point_$$point.log; \
	    grep -h '^LQ SELECT_PACK cost: N' $$log || { echo "LQ SELECT_PACK cost: point $$point not measured (see $$log)"; status=1; }; \
	    grep -q '^LQ SELECT_PACK cost: worst ratio' $$log || status=1; \
	  done; \
	  cat $(TOP_DIR)/logs/cost_lq/point_*.log | awk '/^LQ SELECT_PACK cost: N/ { n++; r = $$(NF-1); if (r > worst) worst = r } \
	    END { printf "LQ SELECT_PACK cost: %d points, worst ratio %.3f (target: at most 1.0, at most 4 passes)\n", n, worst }'; \
	  exit $$status

# The seeded round regression, 200 rounds of rounds_short (LDM_ROUNDS sets the count)
ROUNDS ?= 200
rounds: $(TOP_BIN)
	@mkdir -p $(TOP_DIR)/logs
	@LDM_ROUNDS=$(ROUNDS) $(TOP_BIN) +test=rounds_short > $(TOP_DIR)/logs/rounds.log 2>&1; status=$$?; \
	  grep -h -E '^(round |[0-9]+ passed)' $(TOP_DIR)/logs/rounds.log; \
	  tail -1 $(TOP_DIR)/logs/rounds.log; \
	  exit $$status

# Two SELECT_PACK regions of 2^20 elements of one table under one round,
# about 9.8 million simulated cycles. test-top runs the same test on regions
# of 2^12 elements.
regions-lq: $(TOP_BIN)
	@mkdir -p $(TOP_DIR)/logs
	@LDM_REGIONS=full $(TOP_BIN) +test=select_regions > $(TOP_DIR)/logs/regions_lq.log 2>&1; status=$$?; \
	  grep -h '^select_regions' $(TOP_DIR)/logs/regions_lq.log; \
	  tail -1 $(TOP_DIR)/logs/regions_lq.log; \
	  exit $$status

# Waveform build for debugging one test (LDM_VCD=file.vcd)
top-trace:
	@$(MAKE) --no-print-directory top-build TOP_OBJ=$(TOP_DIR)/trace SIM_OPTS='$(SIM_OPTS) --trace'
