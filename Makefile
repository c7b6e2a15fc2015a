SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
BUILD := build
TOP := lub_top

# shipped builds: file list and top-level parameters
BUILDS := lub lub_lean
lub_FILES := rtl/lub.f
lub_PARAMS :=
lub_lean_FILES := rtl/lub_lean.f
lub_lean_PARAMS := MCAST_EN=0 SHAPER_EN=0 HIST_EN=0 PREEMPT_EN=0 GATE_EN=0

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) $(wildcard rtl/lub_lint.vlt)
SLANG_LINT := slang --quiet -Werror --top $(TOP)
TEST_ARGS ?=

.PHONY: ci ci-checks lint elab test drr-long recfg-long mixes formal coverage mutants model synth gls pnr equiv tools-check tools-versions sim-templates clean

# the checks of ci run side by side on CI_JOBS slots, the longest first, and the runners take
# their further slots from the jobserver of this make, so that the checks share one count.
# The mutants run after them.
CI_JOBS ?= $(shell nproc)
ci:
	@status=0; \
	$(MAKE) --no-print-directory -j $(CI_JOBS) --output-sync=target ci-checks || status=1; \
	$(MAKE) --no-print-directory mutants || status=1; \
	exit $$status

ci-checks: coverage formal test lint elab

# wall and processor time of a runner
TIMED = TIMEFORMAT='$@ took %0R s, %0U s user and %0S s system'; time

include tools/tools.mk
include dv/formal/formal.mk
include dv/coverage/coverage.mk

lint: $(addprefix lint-,$(BUILDS))
elab: $(addprefix elab-,$(BUILDS))

lint-%:
	@mkdir -p $(BUILD)/lint
	@status=passed; \
	$(VERILATOR_LINT) -F $($*_FILES) $(addprefix -G,$($*_PARAMS)) > $(BUILD)/lint/$*.verilator.log 2>&1 \
	  || { status=failed; head -n 100 $(BUILD)/lint/$*.verilator.log; }; \
	$(SLANG_LINT) -F $($*_FILES) $(addprefix -G ,$($*_PARAMS)) > $(BUILD)/lint/$*.slang.log 2>&1 \
	  || { status=failed; head -n 100 $(BUILD)/lint/$*.slang.log; }; \
	echo "lint $*: $$status"; test $$status = passed || { echo "logs in $(BUILD)/lint"; exit 1; }

test:
	@$(TIMED) python3 dv/run_tests.py $(TEST_ARGS)

# drr_long over the four windows of the requirement, outside CI
DRR_WINDOWS ?= 4
DRR_TIMEOUT ?= 1800
drr-long:
	python3 dv/run_tests.py -j 1 --filter '^drr_long$$' --plusargs '+DRR_WINDOWS=$(DRR_WINDOWS)' \
	  --timeout $(DRR_TIMEOUT)

# recfg_random over the 1,000 operations of the requirement, outside CI; RECFG_PREEMPT=20 makes
# one operation in five a PREEMPT write
RECFG_OPS ?= 1000
RECFG_PREEMPT ?= 0
RECFG_TIMEOUT ?= 1800
recfg-long:
	python3 dv/run_tests.py -j 1 --filter '^recfg_random$$' \
	  --plusargs '+RECFG_OPS=$(RECFG_OPS) +RECFG_PREEMPT=$(RECFG_PREEMPT)' --timeout $(RECFG_TIMEOUT)

# the tests that send multicast frames over other frame mixes of their registered seeds, outside CI
MIXES ?= 1-40
MIX_JOBS ?= 3
MIX_TESTS ?= mcast_flood mcast_drain_depth mcast_remap_to_group mcast_remap_to_unicast \
  mcast_remap_overlap mcast_remap_removed_fallback mcast_residence_8 mcast_drain_loaded \
  mcast_lossless_paused_member mcast_lossy_slow_member mcast_buffer_exhaust mcast_drain_applied \
  mcast_drain_return mcast_residence_uplink remap_unicast_group remap_removal_group \
  review_mcast_drain drain_with_standing_hold drain_port all_ports hold_removal_split cov_classify \
  lean_all_ports lean_cov_classify
mixes:
	@$(TIMED) python3 dv/run_tests.py -j $(MIX_JOBS) --mixes $(MIXES) \
	  --filter '^($(subst $(space),|,$(strip $(MIX_TESTS))))$$'

mutants:
	@$(TIMED) dv/mutants/run.sh

# protocol models, outside CI
MODEL_THREADS ?= 2
model:
	@mkdir -p $(BUILD)/model
	@models="$(wildcard dv/protocol/*.m)"; test -n "$$models" || { echo "model: no model in dv/protocol"; exit 1; }; \
	status=0; \
	for model in $$models; do \
	  name=$$(basename $$model .m); \
	  TIMEFORMAT="model $$name: %R s, %U s user"; \
	  rumur --threads $(MODEL_THREADS) --output $(BUILD)/model/$$name.c $$model \
	    && cc -std=gnu11 -O2 -mcx16 -o $(BUILD)/model/$$name $(BUILD)/model/$$name.c -lpthread \
	    && time $(BUILD)/model/$$name > $(BUILD)/model/$$name.log \
	    && grep -E "error found|states, " $(BUILD)/model/$$name.log \
	    && echo "model $$name: passed" || { status=1; tail -n 40 $(BUILD)/model/$$name.log; echo "model $$name: failed"; }; \
	done; \
	exit $$status

clean:
	rm -rf $(BUILD)
