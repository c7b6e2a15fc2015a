# simulator command templates, filled in by the test runner per test
export LUB_SIM_BUILD := poppy elab -F {files} --top {top} {params} {defines}
export LUB_SIM_RUN := poppy sim -F {files} --top {top} --seed {seed} --threads 1 \
  --two-state=random:{seed} --two-state-module {dut} {params} {defines} {plusargs}

# clock gate wrapper, kept as a black box by the elaboration check
CLOCK_GATE ?= lub_clock_gate

# elaboration check: any warning or error of the synthesis reader fails it
elab-%:
	@mkdir -p $(BUILD)/elab
	@if gatesyn lint --top $(TOP) --rules chip --no-latches --blackbox $(CLOCK_GATE) \
	    -F $($*_FILES) $(addprefix -G,$($*_PARAMS)) > $(BUILD)/elab/$*.log 2>&1 \
	  && ! grep -q -E '^(Warning|ERROR)' $(BUILD)/elab/$*.log; then \
	  echo "elab $*: passed"; \
	else \
	  grep -v -E '^(generated-by|Note):' $(BUILD)/elab/$*.log | head -n 100; echo "elab $*: failed"; exit 1; \
	fi

# synthesis of the full-size default build at the slow corner
SYNTH_DIR := $(BUILD)/synth
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	NUM_CORES=$$(nproc) gatesyn tools/synth.tcl $(TOP) $(lub_FILES) syn/$(TOP).sdc $(SYNTH_DIR) $(lub_PARAMS) \
	  2>&1 | tee $(SYNTH_DIR)/synth.log
	@! grep '^Warning: \[SDC-' $(SYNTH_DIR)/synth.log || { echo "synth: the constraints do not fit the design"; exit 1; }
	@cat $(SYNTH_DIR)/$(TOP).results.txt

pnr:
	@echo "pnr: the layout flow is not set up yet"; exit 1

# the tools that CI runs
tools-check:
	@for tool in poppy gatesyn; do \
	  command -v $$tool > /dev/null || { echo "$$tool is not on PATH"; exit 1; }; \
	done

tools-versions:
	@for tool in poppy gatesyn eqcheck; do $$tool --version 2>&1 | head -1; done
	@laypnr -version 2>&1 | head -1

sim-templates:
	@echo '$(LUB_SIM_BUILD)'; echo '$(LUB_SIM_RUN)'
