SHELL := /bin/bash
.SHELLFLAGS := -o pipefail -c
BUILD := build
TOP := lub_top

# shipped builds: file list and top-level parameters
BUILDS := lub lub_lean
lub_FILES := rtl/lub.f
lub_PARAMS :=
lub_lean_FILES := rtl/lub_lean.f
lub_lean_PARAMS := MCAST_EN=0 SHAPER_EN=0 HIST_EN=0

VERILATOR_LINT := verilator --lint-only -Wall --top-module $(TOP) $(wildcard rtl/lub_lint.vlt)
SLANG_LINT := slang --quiet -Werror --top $(TOP)
TEST_ARGS ?=

.PHONY: ci lint elab test formal coverage mutants model synth gls pnr eqcheck tools-check tools-versions sim-templates clean

ci: lint test elab formal coverage mutants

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
	python3 dv/run_tests.py $(TEST_ARGS)

mutants:
	dv/mutants/run.sh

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
