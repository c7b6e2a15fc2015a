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

# synthesis of the full-size default build at the slow corner, outside CI
SYNTH_DIR := $(BUILD)/synth
NUM_CORES ?= $(shell nproc)
SYNTH = NUM_CORES=$(NUM_CORES) gatesyn tools/synth.tcl
synth:
	@test -n "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(SYNTH_DIR)
	$(SYNTH) $(TOP) $(lub_FILES) syn/$(TOP).sdc $(SYNTH_DIR) $(lub_PARAMS) 2>&1 | tee $(SYNTH_DIR)/synth.log
	@! grep '^Warning: \[SDC-' $(SYNTH_DIR)/synth.log || { echo "synth: the constraints do not fit the design"; exit 1; }
	@cat $(SYNTH_DIR)/$(TOP).results.txt

# layout of one unit through the stock flow, with the router in place of openroad, outside CI
PNR_UNIT ?= lub_cls
PNR_DIR = $(BUILD)/pnr/$(PNR_UNIT)
PNR_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(PNR_DIR)) DESIGN_NAME=$(PNR_UNIT) \
  SYNTH_NETLIST_FILES=$(abspath $(PNR_DIR)/synth/$(PNR_UNIT).v) \
  OPENROAD_EXE=$$(command -v laypnr) NUM_CORES=$(NUM_CORES)
pnr:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_DIR)/synth
	$(SYNTH) $(PNR_UNIT) $(lub_FILES) syn/$(TOP).sdc $(PNR_DIR)/synth $(lub_PARAMS) 2>&1 \
	  | tee $(PNR_DIR)/synth/synth.log
	@! grep '^Warning: \[SDC-' $(PNR_DIR)/synth/synth.log || { echo "pnr: the constraints do not fit $(PNR_UNIT)"; exit 1; }
	@status=passed; \
	$(PNR_FLOW) finish > $(PNR_DIR)/flow.log 2>&1 || status=failed; \
	$(PNR_FLOW) RUN_SCRIPT=$(abspath syn/corners.tcl) RUN_LOG_NAME_STEM=corners run > $(PNR_DIR)/corners.log 2>&1 \
	  || status=failed; \
	! grep -h -E '^(\[ERROR|\[WARNING DRT-9910|Error:)' $(PNR_DIR)/flow.log || status=failed; \
	grep -h 'Number of violations' $(PNR_DIR)/flow.log | tail -n 1; \
	sed -n '/^corner /,$$p' $(PNR_DIR)/corners.log; \
	echo "pnr $(PNR_UNIT): $$status, logs in $(PNR_DIR)"; test $$status = passed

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
