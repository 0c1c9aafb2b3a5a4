# One harness for both builds. The shared bench, scenario library and tests
# compile into both binaries. Each build adds its port adapter and the tests
# of what it alone has (files ending in _lq or _lb).
TB_DIR      := dv/tb
TB_MERGE    := dv/model/ldm_merge.cpp $(TB_DIR)/downlink.cpp
TB_SHARED   := $(TB_DIR)/main.cpp $(TB_DIR)/bench.cpp $(TB_DIR)/scenario.cpp $(TB_DIR)/select_runs.cpp $(TB_DIR)/select_region.cpp \
               $(filter-out %_lq.cpp %_lb.cpp,$(wildcard $(TB_DIR)/tests_*.cpp)) \
               dv/model/ldm_model.cpp dv/model/ldm_select.cpp dv/model/ldm_train.cpp dv/model/ldm_unpack.cpp dv/model/ldm_aes.cpp \
               dv/common/ahb_slave.cpp dv/common/axi_slave.cpp $(TB_MERGE)
TB_HDR      := $(wildcard $(TB_DIR)/*.h dv/model/*.h dv/common/*.h)
TB_CFLAGS   := -std=c++17 -O2 -ffp-contract=off -I$(CURDIR)/dv/common -I$(CURDIR)/dv/model -I$(CURDIR)/$(TB_DIR)

# MERGE MODEL SELF-TEST
# The downlink builder against the model's decoder and merge arithmetic, with
# zlib as the CRC reference. It needs no simulator.
MERGE_MODEL_DIR := $(BUILD)/merge_model
MERGE_MODEL_BIN := $(MERGE_MODEL_DIR)/merge_selftest
MERGE_MODEL_SRC := dv/model/merge_selftest.cpp dv/model/ldm_merge.cpp dv/model/ldm_model.cpp dv/model/ldm_select.cpp \
                   dv/model/ldm_train.cpp dv/model/ldm_unpack.cpp dv/model/ldm_aes.cpp $(TB_DIR)/downlink.cpp

.PHONY: test-merge-model

$(MERGE_MODEL_BIN): $(MERGE_MODEL_SRC) $(TB_HDR)
	@mkdir -p $(MERGE_MODEL_DIR)
	$(CXX) $(TB_CFLAGS) -Wall -Wextra -o $@ $(MERGE_MODEL_SRC) -lz

test-merge-model: $(MERGE_MODEL_BIN)
	@$(MERGE_MODEL_BIN)

# NOISE MODEL SELF-TEST
# The alias table builder in exact integers, the chi-square harness, the
# model's sampler at sigma 1, 6 and 12 grid steps, and the model's clipping and
# noise arithmetic. It needs no simulator.
NOISE_MODEL_DIR := $(BUILD)/noise_model
NOISE_MODEL_BIN := $(NOISE_MODEL_DIR)/noise_selftest
NOISE_MODEL_SRC := dv/model/noise_selftest.cpp dv/model/ldm_aes.cpp $(TB_DIR)/noise_table.cpp dv/model/ldm_merge.cpp \
                   dv/model/ldm_model.cpp dv/model/ldm_select.cpp dv/model/ldm_train.cpp dv/model/ldm_unpack.cpp

.PHONY: test-noise-model

$(NOISE_MODEL_BIN): $(NOISE_MODEL_SRC) $(TB_HDR)
	@mkdir -p $(NOISE_MODEL_DIR)
	$(CXX) $(TB_CFLAGS) -Wall -Wextra -o $@ $(NOISE_MODEL_SRC) -lz

test-noise-model: $(NOISE_MODEL_BIN)
	@$(NOISE_MODEL_BIN)

# LQ BUILD

TOP_DIR     := $(BUILD)/top
TOP_SIM     ?= $(SIM_VERILATE)
TOP_OBJ     ?= $(TOP_DIR)/obj
TOP_BIN     := $(TOP_OBJ)/Vtb_lq
TOP_TESTS   ?= all
TOP_PARALLEL ?= $(JOBS)
TOP_KNOWN   := $(TB_DIR)/known_issues_lq.txt
TOP_CHECKERS_F ?= $(CHECKERS_F)
TOP_CPP     := $(TB_SHARED) $(TB_DIR)/bus_ahb.cpp $(wildcard $(TB_DIR)/*_lq.cpp)
TOP_HDR     := $(TB_HDR)
TOP_RTL     := $(filter %.v %.sv %.vh,$(shell cat $(LQ_RTL_F) $(TOP_CHECKERS_F) 2>/dev/null)) \
               $(wildcard $(INCLUDE)/*.vh)
TOP_CFLAGS  := $(TB_CFLAGS)
TOP_LDFLAGS := -lz

.PHONY: test-top test-top-verilator test-top-nochk bw-lq cost-lq merge-cost merge-cost-lq rounds regions-lq opt-rate top-build top-trace

top-build: $(TOP_BIN)

$(TOP_BIN): $(TB_DIR)/tb_lq.sv $(TOP_CPP) $(TOP_HDR) $(LQ_RTL_F) $(TOP_CHECKERS_F) $(TOP_RTL)
	@mkdir -p $(TOP_OBJ)
	$(TOP_SIM) --cc --exe --build $(SIM_OPTS) -Wno-fatal --top-module tb_lq \
	  -Mdir $(TOP_OBJ) -o Vtb_lq -CFLAGS "$(TOP_CFLAGS)" -LDFLAGS "$(TOP_LDFLAGS)" \
	  -f $(LQ_RTL_F) -f $(TOP_CHECKERS_F) $(TB_DIR)/tb_lq.sv $(abspath $(TOP_CPP)) \
	  > $(TOP_OBJ)/build.log 2>&1 || (tail -40 $(TOP_OBJ)/build.log; exit 1)

# Every test, or the ones named in TOP_TESTS (make test-top TOP_TESTS="gather_sum fence_timeout")
test-top: $(TOP_BIN)
	@$(TB_DIR)/run_tests.sh $(TOP_BIN) $(TOP_KNOWN) $(TOP_DIR)/logs $(TOP_PARALLEL) $(TOP_TESTS)

# The same tests on the open simulator, which also serves the coverage build
test-top-verilator:
	@$(MAKE) --no-print-directory test-top TOP_SIM='$(VERILATOR)' TOP_OBJ=$(TOP_DIR)/verilator

# The same tests without the bound checkers, to tell a checker's report from a
# difference against the model
test-top-nochk:
	@$(MAKE) --no-print-directory test-top TOP_CHECKERS_F=$(TB_DIR)/no_checkers.f TOP_OBJ=$(TOP_DIR)/nochk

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

# LB BUILD
LB_DIR      := $(BUILD)/tb_lb
LB_SIM      ?= $(SIM_VERILATE)
LB_OBJ      ?= $(LB_DIR)/obj
LB_BIN      := $(LB_OBJ)/Vtb_lb
LB_TESTS    ?= all
LB_PARALLEL ?= $(JOBS)
LB_KNOWN    := $(TB_DIR)/known_issues_lb.txt
LB_CPP      := $(TB_SHARED) $(TB_DIR)/bus_axi.cpp $(TB_DIR)/stream.cpp \
               $(wildcard $(TB_DIR)/*_lb.cpp)
LB_HDR      := $(TB_HDR)
LB_RTL      := $(filter %.v %.sv %.vh,$(shell cat $(LB_RTL_F) $(LB_CHECKERS_F) 2>/dev/null)) \
               $(wildcard $(INCLUDE)/*.vh)
LB_CFLAGS   := $(TB_CFLAGS)
LB_LDFLAGS  := -lz
LB_DUMP     := $(LB_DIR)/pool
LB_SELECT_DUMP := $(LB_DIR)/select
LB_TRAIN    := $(LB_DIR)/train
LB_MERGE_DUMP := $(LB_DIR)/merge

.PHONY: test-lb bw-lb opt-rate-lb stream-rate-lb cost-lb merge-cost-lb rounds-lb lb-build lb-trace index-wrap

lb-build: $(LB_BIN)

$(LB_BIN): $(TB_DIR)/tb_lb.sv $(LB_CPP) $(LB_HDR) $(LB_RTL_F) $(LB_CHECKERS_F) $(LB_RTL)
	@mkdir -p $(LB_OBJ)
	$(LB_SIM) --cc --exe --build $(SIM_OPTS) -Wno-fatal --top-module tb_lb \
	  -Mdir $(LB_OBJ) -o Vtb_lb -CFLAGS "$(LB_CFLAGS)" -LDFLAGS "$(LB_LDFLAGS)" \
	  -f $(LB_RTL_F) -f $(LB_CHECKERS_F) $(TB_DIR)/tb_lb.sv $(abspath $(LB_CPP)) \
	  > $(LB_OBJ)/build.log 2>&1 || (tail -40 $(LB_OBJ)/build.log; exit 1)

# Every test, or the ones named in LB_TESTS, then the NumPy check of every
# pooled vector and every SELECT_PACK job that the tests compared, the
# SoftFloat check of every row write-back of BACKWARD and UPDATE and of every
# element that a MERGE merged
test-lb: $(LB_BIN) pydeps
	@rm -rf $(LB_DUMP) $(LB_TRAIN) $(LB_SELECT_DUMP) $(LB_MERGE_DUMP)
	@mkdir -p $(LB_DUMP) $(LB_TRAIN) $(LB_SELECT_DUMP) $(LB_MERGE_DUMP)
	@status=0; \
	  LDM_DUMP_DIR=$(abspath $(LB_DUMP)) LDM_TRAIN_DIR=$(abspath $(LB_TRAIN)) \
	  LDM_SELECT_DUMP=$(abspath $(LB_SELECT_DUMP)) LDM_MERGE_DUMP=$(abspath $(LB_MERGE_DUMP)) \
	    $(TB_DIR)/run_tests.sh $(LB_BIN) $(LB_KNOWN) $(LB_DIR)/logs \
	    $(LB_PARALLEL) $(LB_TESTS) > $(LB_DIR)/results.txt 2>&1 || status=1; \
	  grep -v -E '^[0-9]+ passed, [0-9]+ failed' $(LB_DIR)/results.txt; \
	  $(PYDEPS_ENV) $(PYTHON) $(TB_DIR)/pool_check.py $(LB_DUMP) > $(LB_DIR)/pool_check.txt 2>&1; pstatus=$$?; \
	  cat $(LB_DIR)/pool_check.txt; \
	  $(PYDEPS_ENV) $(PYTHON) $(TB_DIR)/select_check.py $(LB_SELECT_DUMP) > $(LB_DIR)/select_check.txt 2>&1; \
	  sstatus=$$?; cat $(LB_DIR)/select_check.txt; \
	  $(PYDEPS_ENV) $(PYTHON) $(TB_DIR)/train_check.py $(LB_TRAIN) > $(LB_DIR)/train_check.txt 2>&1; tstatus=$$?; \
	  cat $(LB_DIR)/train_check.txt; \
	  $(PYDEPS_ENV) $(PYTHON) $(TB_DIR)/merge_check.py $(LB_MERGE_DUMP) > $(LB_DIR)/merge_check.txt 2>&1; mstatus=$$?; \
	  cat $(LB_DIR)/merge_check.txt; \
	  passed=$$(sed -n -E 's/^([0-9]+) passed, ([0-9]+) failed/\1/p' $(LB_DIR)/results.txt); \
	  failed=$$(sed -n -E 's/^([0-9]+) passed, ([0-9]+) failed/\2/p' $(LB_DIR)/results.txt); \
	  [ -n "$$passed" ] || { passed=0; failed=1; status=1; }; \
	  if [ $$pstatus -eq 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); status=1; fi; \
	  if [ $$sstatus -eq 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); status=1; fi; \
	  if [ $$tstatus -eq 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); status=1; fi; \
	  if [ $$mstatus -eq 0 ]; then passed=$$((passed + 1)); else failed=$$((failed + 1)); status=1; fi; \
	  echo "$$passed passed, $$failed failed"; \
	  exit $$status

bw-lb: $(LB_BIN)
	@mkdir -p $(LB_DIR)/logs
	@status=0; for test in bw_lb_aligned bw_lb_misaligned; do \
	  $(LB_BIN) +test=$$test > $(LB_DIR)/logs/$$test.log 2>&1 || status=1; \
	  grep -h -A2 '^LB gather AXI read-data occupancy' $(LB_DIR)/logs/$$test.log || \
	    { echo "$$test: not measured (see $(LB_DIR)/logs/$$test.log)"; status=1; }; \
	  tail -1 $(LB_DIR)/logs/$$test.log; \
	done; exit $$status

# Selection cost sweep, N from 1 to 2^20, each point in a process of its own,
# JOBS at a time. test-lb runs the small points.
COST_LB_POINTS := 1:1 8:2 64:8 1000:16 1000:1000 8192:2048 65536:16 65536:16384 1048576:16 1048576:16384
cost-lb: $(LB_BIN)
	@rm -rf $(LB_DIR)/logs/cost_lb && mkdir -p $(LB_DIR)/logs/cost_lb
	@printf '%s\n' $(COST_LB_POINTS) | xargs -P $(JOBS) -I{} sh -c \
	  'LDM_COST_POINTS=full LDM_COST_POINT={} $(LB_BIN) +test=select_cost > $(LB_DIR)/logs/cost_lb/point_{}.log 2>&1'; \
	  status=$$?; \
	  for point in $(COST_LB_POINTS); do \
	    log=$(LB_DIR)/logs/cost_lb/point_$$point.log; \
	    grep -h '^LB SELECT_PACK cost: N' $$log || { echo "LB SELECT_PACK cost: point $$point not measured (see $$log)"; status=1; }; \
	    grep -q '^LB SELECT_PACK cost: worst ratio' $$log || status=1; \
	  done; \
	  cat $(LB_DIR)/logs/cost_lb/point_*.log | awk '/^LB SELECT_PACK cost: N/ { n++; r = $$(NF-1); if (r > worst) worst = r } \
	    END { printf "LB SELECT_PACK cost: %d points, worst ratio %.3f (target: at most 1.0, at most 4 passes)\n", n, worst }'; \
	  exit $$status

# MERGE cost sweep, N from 1 to 2^20, every base point at dims 8, 16, 64 and
# 128, and padded rows of dim 8 (8s24 is dim 8 with a stride of 24 bytes).
# A table of dim 8 holds at most 65,536 x 8 = 2^19 elements, so dim 8 runs
# 2^19 where the base list has 2^20. Each point runs in a process of its own,
# JOBS at a time, the largest N first, and the target applies to the
# selection cost's memory. LB also runs each point at the 40 cycles of read
# latency of bw-lb, whose ratio is reported and not a target. The LQ bandwidth
# run has the same zero-wait memory as the selection cost. test-top and
# test-lb run nine small points.
MERGE_COST_DIMS := 8 16 64 128
MERGE_COST_BASE := 1048576:100:raw:1024 1048576:100:int8:1024 1048576:one:raw:1024 \
                   100000:100:int8:1024 100000:50:raw:64 100000:1:int8:256 30000:100:int8:256 30000:1:int8:64 \
                   20000:100:raw:256 10000:one:int8:1024 10000:1:raw:1024 10000:50:int8:1024 10000:100:raw:256 \
                   8192:100:int8:1024 8192:one:raw:1024 3000:100:raw:1024 1000:1:raw:1024 \
                   1000:50:int8:256 1000:100:int8:64 1000:one:raw:1024 300:1:int8:1024 \
                   100:100:raw:64 100:one:int8:1024 100:50:int8:64 10:100:int8:64 10:50:raw:64 \
                   1:one:int8:64 1:one:raw:1024
MERGE_COST_PADDED := 8s24:100000:100:int8:1024 8s18:10000:100:int8:1024 8s24:10000:100:raw:256 \
                     8s24:1000:50:int8:256
merge_cost_point = $(if $(filter 8,$(1)),$(patsubst 8:1048576:%,8:524288:%,8:$(2)),$(1):$(2))
MERGE_COST_POINTS := $(foreach base,$(MERGE_COST_BASE),$(foreach dim,$(MERGE_COST_DIMS),$(call merge_cost_point,$(dim),$(base)))) \
                     $(MERGE_COST_PADDED)
MERGE_COST_LQ_LOGS := $(TOP_DIR)/logs/merge_cost_lq
MERGE_COST_LB_LOGS := $(LB_DIR)/logs/merge_cost_lb

# Runs the points of the builds given ($(1) is lq, lb or both), the largest N
# of either build first
merge_cost_run = \
  for build in $(1); do \
    case $$build in lq) rm -rf $(MERGE_COST_LQ_LOGS); mkdir -p $(MERGE_COST_LQ_LOGS) ;; \
                    lb) rm -rf $(MERGE_COST_LB_LOGS); mkdir -p $(MERGE_COST_LB_LOGS) ;; esac; \
    for point in $(MERGE_COST_POINTS); do echo "$$build:$$point"; done; \
  done | sort -s -t: -k3,3nr | xargs -P $(JOBS) -I{} sh -c \
    'build=$${1%%:*}; point=$${1\#*:}; \
     case $$build in lq) binary=$(TOP_BIN); logs=$(MERGE_COST_LQ_LOGS) ;; \
                     *) binary=$(LB_BIN); logs=$(MERGE_COST_LB_LOGS) ;; esac; \
     LDM_MERGE_POINT=$$point $$binary +test=merge_cost > $$logs/point_$$point.log 2>&1' _ {}

# One line per point and the worst ratio of each column. $(1) is the build
# name, $(2) its logs and $(3) the second column's name. Sets status.
merge_cost_report = \
  for point in $(MERGE_COST_POINTS); do \
    log=$(2)/point_$$point.log; \
    grep -h '^$(1) MERGE cost: dim' $$log || { echo "$(1) MERGE cost: point $$point not measured (see $$log)"; status=1; }; \
    grep -q '^PASS merge_cost' $$log || { echo "$(1) MERGE cost: point $$point failed (see $$log)"; status=1; }; \
  done; \
  for point in $(MERGE_COST_POINTS); do cat $(2)/point_$$point.log; done 2>/dev/null | \
    awk -v second='$(3)' '/^$(1) MERGE cost: dim/ { \
      n++; label = $$0; sub(/^$(1) MERGE cost: /, "", label); sub(/:.*/, "", label); \
      rest = $$0; k = 0; \
      while (match(rest, /ratio [0-9.]+/)) { k++; r[k] = substr(rest, RSTART + 6, RLENGTH - 6) + 0; rest = substr(rest, RSTART + RLENGTH) }; \
      if (r[1] > worst1) { worst1 = r[1]; at1 = label }; \
      if (r[2] > worst2) { worst2 = r[2]; at2 = label }; \
      if (r[2] > 1.0) { over++; list[over] = label " ratio " r[2] } } \
    END { printf "$(1) MERGE cost: %d points, worst ratio %.3f at %s (target: at most 1.0)\n", n, worst1, at1; \
          printf "$(1) MERGE cost: worst ratio %.3f at %s, %s (reported, not a target)\n", worst2, second, at2; \
          for (i = 1; i <= over; i++) printf "$(1) MERGE cost: above 1.0 at %s: %s\n", second, list[i]; \
          if (over == 0) printf "$(1) MERGE cost: no point above 1.0 at %s\n", second }'

merge-cost-lq: $(TOP_BIN)
	@$(call merge_cost_run,lq); status=0; \
	  $(call merge_cost_report,LQ,$(MERGE_COST_LQ_LOGS),the zero-wait memory of bw-lq); exit $$status

merge-cost-lb: $(LB_BIN)
	@$(call merge_cost_run,lb); status=0; \
	  $(call merge_cost_report,LB,$(MERGE_COST_LB_LOGS),latency 40); exit $$status

# Both builds in one pool, so that JOBS bounds the processes
merge-cost: $(TOP_BIN) $(LB_BIN)
	@$(call merge_cost_run,lq lb); status=0; \
	  $(call merge_cost_report,LQ,$(MERGE_COST_LQ_LOGS),the zero-wait memory of bw-lq); \
	  $(call merge_cost_report,LB,$(MERGE_COST_LB_LOGS),latency 40); exit $$status

# The seeded LB round regression, 200 rounds of rounds_short_lb (LDM_ROUNDS
# sets the count), with the NumPy check of every SELECT_PACK
ROUNDS ?= 200
rounds-lb: $(LB_BIN) pydeps
	@rm -rf $(LB_DIR)/rounds_select && mkdir -p $(LB_DIR)/logs $(LB_DIR)/rounds_select
	@LDM_ROUNDS=$(ROUNDS) LDM_SELECT_DUMP=$(abspath $(LB_DIR)/rounds_select) $(LB_BIN) +test=rounds_short_lb \
	  > $(LB_DIR)/logs/rounds_lb.log 2>&1; status=$$?; \
	  grep -h -E '^(round |[0-9]+ passed)' $(LB_DIR)/logs/rounds_lb.log; \
	  tail -1 $(LB_DIR)/logs/rounds_lb.log; \
	  $(PYDEPS_ENV) $(PYTHON) $(TB_DIR)/select_check.py $(LB_DIR)/rounds_select || status=1; \
	  exit $$status

# UPDATE cycles per row at dims 8 and 128, SGD and Adagrad, 40 and 4 cycles of
# read latency
opt-rate-lb: $(LB_BIN)
	@mkdir -p $(LB_DIR)/logs
	@$(LB_BIN) +test=update_rate_lb > $(LB_DIR)/logs/update_rate_lb.log 2>&1; status=$$?; \
	  grep -h '^LB UPDATE cycles per row' $(LB_DIR)/logs/update_rate_lb.log || \
	    { echo "update_rate_lb: not measured (see $(LB_DIR)/logs/update_rate_lb.log)"; status=1; }; \
	  tail -1 $(LB_DIR)/logs/update_rate_lb.log; exit $$status

# BACKWARD gradient stream rate on 32-lookup bags of 64-element rows, with
# every stall attributed to the slot pipeline
stream-rate-lb: $(LB_BIN)
	@mkdir -p $(LB_DIR)/logs
	@$(LB_BIN) +test=stream_rate_lb > $(LB_DIR)/logs/stream_rate_lb.log 2>&1; status=$$?; \
	  grep -h -A1 '^LB gradient stream: [0-9]' $(LB_DIR)/logs/stream_rate_lb.log || \
	    { echo "stream_rate_lb: not measured (see $(LB_DIR)/logs/stream_rate_lb.log)"; status=1; }; \
	  tail -1 $(LB_DIR)/logs/stream_rate_lb.log; exit $$status

# The ring indices across 2^16 on both builds: 65,536 command ring jobs,
# SELECT_PACK jobs that take UPQ_PROD across the wrap, and a MERGE of more
# than 65,536 packets whose SEQ wraps, in a process each, JOBS at a time.
# test-top and test-lb take the same steps at index 256.
INDEX_WRAP_RUNS := $(TOP_BIN):cmd_index_wrap $(TOP_BIN):upq_index_wrap $(TOP_BIN):merge_seq_wrap \
                   $(LB_BIN):cmd_index_wrap $(LB_BIN):upq_index_wrap $(LB_BIN):merge_seq_wrap
index-wrap: $(TOP_BIN) $(LB_BIN)
	@rm -rf $(BUILD)/index_wrap && mkdir -p $(BUILD)/index_wrap
	@printf '%s\n' $(INDEX_WRAP_RUNS) | xargs -P $(JOBS) -I{} sh -c \
	  'run={}; binary=$${run%%:*}; test=$${run##*:}; build=$$(basename $$binary); \
	   LDM_INDEX_WRAP=full timeout 7200 $$binary +test=$$test > $(BUILD)/index_wrap/$$build.$$test.log 2>&1'; \
	  status=0; \
	  for run in $(INDEX_WRAP_RUNS); do \
	    binary=$${run%%:*}; test=$${run##*:}; log=$(BUILD)/index_wrap/$$(basename $$binary).$$test.log; \
	    line=$$(grep -h -E '^(PASS|FAIL) ' $$log | tail -1); \
	    echo "$$(basename $$binary): $${line:-FAIL $$test: no result (see $$log)}"; \
	    case "$$line" in PASS*) ;; *) status=1 ;; esac; \
	  done; \
	  exit $$status

# Waveform build for debugging one test (LDM_VCD=file.vcd)
lb-trace:
	@$(MAKE) --no-print-directory lb-build LB_OBJ=$(LB_DIR)/trace SIM_OPTS='$(SIM_OPTS) --trace'
