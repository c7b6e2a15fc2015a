# simulator command templates, filled in by the test runner per test
export LUB_SIM_BUILD := poppy elab -F {files} --top {top} {params} {defines}
export LUB_SIM_RUN := poppy sim -F {files} --top {top} --seed {seed} --threads 1 --build-threads 1 \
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

# one top-level test on the synthesized netlist in place of the RTL, with the platform's cell models
# and the macro models of the RAM unit tests' file list, every register from X, outside CI
GLS_TEST ?= smoke_ul
GLS_NETLIST ?= $(SYNTH_DIR)/$(TOP).v
GLS_THREADS ?= 1
GLS_MEMORY_KB ?= 8388608
GLS_DIR := $(BUILD)/gls
GLS_CELLS = $(FLOW_HOME)/platforms/asap7/verilog/stdcell
GLS_MACRO_LIST := dv/unit/ram/tb_ram.f
gls:
	@test -n "$(FLOW_HOME)" || { echo "gls: FLOW_HOME is not set"; exit 1; }
	@test -s $(GLS_NETLIST) || { echo "gls: no netlist $(GLS_NETLIST), run make synth first"; exit 1; }
	@mkdir -p $(GLS_DIR)
	@entry=$$(grep -E '^name=$(GLS_TEST) ' dv/tb/tests.list); \
	echo "$$entry" | grep -q ' files=dv/tb/tb.f ' \
	  || { echo "gls: $(GLS_TEST) is not a test of the default build in dv/tb/tests.list"; exit 1; }; \
	seed=$$(echo "$$entry" | sed -E 's/.* seed=([0-9]+).*/\1/'); \
	args=$$(echo "$$entry" | sed -E 's/.* args="([^"]*)".*/\1/'); \
	macros=$$(sed -e 's|//.*||' -e 's|#.*||' $(GLS_MACRO_LIST) | grep -E '/macros/[^/]+\.s?v$$'); \
	test -n "$$macros" || { echo "gls: no macro model in $(GLS_MACRO_LIST)"; exit 1; }; \
	cells=$$(ls $(GLS_CELLS)/asap7sc7p5t_*_RVT_*.v) || { echo "gls: no cell models in $(GLS_CELLS)"; exit 1; }; \
	{ for file in $$cells $(GLS_CELLS)/empty.v; do echo "-v $$file"; done; \
	  for file in $$macros; do echo "-v $(abspath $(dir $(GLS_MACRO_LIST)))/$$file"; done; \
	  echo "$(abspath $(GLS_NETLIST))"; echo "-F $(abspath dv/tb/bench.f)"; } > $(GLS_DIR)/gls.f; \
	echo "gls $(GLS_TEST): seed $$seed, $$(echo $$macros | wc -w) macro models, netlist $(GLS_NETLIST)"; \
	status=passed; \
	( ulimit -v $(GLS_MEMORY_KB); cd $(GLS_DIR) && /usr/bin/time -f 'gls time: %e s wall, %M KB peak' \
	  poppy sim -F gls.f --top tb --seed $$seed --threads $(GLS_THREADS) --timescale 1ns/1ps -nospecify \
	  -DLUB_NETLIST $$args ) > $(GLS_DIR)/$(GLS_TEST).log 2>&1 || status=failed; \
	grep -q -x 'TEST PASSED' $(GLS_DIR)/$(GLS_TEST).log || status=failed; \
	grep -q -E '^control outputs unknown before reset: [1-9]' $(GLS_DIR)/$(GLS_TEST).log || status=failed; \
	grep -q -E '^control outputs checked on [1-9][0-9]* cycles, 0 of' $(GLS_DIR)/$(GLS_TEST).log || status=failed; \
	grep -E '^(cycles |control outputs |gls time|TEST )' $(GLS_DIR)/$(GLS_TEST).log; \
	test $$status = passed || grep -m 20 -i -E 'error|fatal|unknown' $(GLS_DIR)/$(GLS_TEST).log; \
	echo "gls $(GLS_TEST): $$status, log in $(GLS_DIR)/$(GLS_TEST).log"; test $$status = passed

# layout of each unit through the stock flow, with the router in place of openroad, smallest first,
# outside CI; the port delays count from the clock at a register of the unit. A job is a unit, or a
# unit with a suffix for another of its parameter sets in the default build (pnr-lub_qm-dl)
PNR_JOBS ?= lub_sched lub_rx lub_rx-du lub_alloc lub_cls lub_tx lub_tx-dl lub_adm lub_merge lub_merge-dl \
  lub_buf lub_recfg lub_csr lub_qm lub_qm-dl
# parameters of each job that is not a unit in its own defaults, given to synthesis in place of the
# default build's; lub_buf and both queue managers at a reduced size
PNR_PARAMS_lub_buf ?= ROWS=64
PNR_PARAMS_lub_qm ?= CELLS=1024
PNR_PARAMS_lub_rx-du ?= DATA_W=512 PORT=8
PNR_PARAMS_lub_merge-dl ?= NUM_IN=2
PNR_PARAMS_lub_tx-dl ?= NUM_OUT=8 DATA_W=64 QUEUE_BASE=0 FIFO_CELLS=2
PNR_PARAMS_lub_qm-dl ?= NUM_OUT=8 QUEUE_BASE=0 MCAST_EN=1 CELLS=1024
pnr_unit = $(firstword $(subst -, ,$(1)))
pnr_params = $(if $(PNR_PARAMS_$(1)),$(PNR_PARAMS_$(1)),$(lub_PARAMS))
pnr_dir = $(BUILD)/pnr/$(1)
pnr_flow = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(abspath syn/config.mk) \
  WORK_HOME=$(abspath $(call pnr_dir,$(1))) DESIGN_NAME=$(call pnr_unit,$(1)) \
  SYNTH_NETLIST_FILES=$(abspath $(call pnr_dir,$(1))/synth/$(call pnr_unit,$(1)).v) \
  OPENROAD_EXE=$$(command -v laypnr) LUB_PORT_CLOCK_AT_REGISTER=1 \
  NUM_CORES=$(NUM_CORES)
pnr:
	@status=0; \
	for job in $(PNR_JOBS); do $(MAKE) --no-print-directory pnr-$$job || status=1; done; \
	python3 syn/pnr_report.py $(BUILD)/pnr $(PNR_JOBS) | tee $(BUILD)/pnr/results.txt || status=1; \
	exit $$status

pnr-%:
	@test -n "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@rm -rf $(call pnr_dir,$*)
	@mkdir -p $(call pnr_dir,$*)/synth
	@SYNTH_STAGES=$(abspath $(call pnr_dir,$*)/synth/stages) \
	  $(SYNTH) $(call pnr_unit,$*) $(lub_FILES) syn/$(TOP).sdc $(call pnr_dir,$*)/synth $(call pnr_params,$*) \
	  > $(call pnr_dir,$*)/synth/synth.log 2>&1 || { echo "pnr $*: synthesis failed"; exit 1; }
	@! grep '^Warning: \[SDC-' $(call pnr_dir,$*)/synth/synth.log || { echo "pnr $*: the constraints do not fit"; exit 1; }
	@status=passed; \
	$(call pnr_flow,$*) finish > $(call pnr_dir,$*)/flow.log 2>&1 || status=failed; \
	$(call pnr_flow,$*) RUN_SCRIPT=$(abspath syn/corners.tcl) RUN_LOG_NAME_STEM=corners run \
	  > $(call pnr_dir,$*)/corners.log 2>&1 || status=failed; \
	! grep -h -E '^(\[ERROR|\[WARNING DRT-9910|Error:)' $(call pnr_dir,$*)/flow.log || status=failed; \
	$(call pnr_prove,$*) > $(call pnr_dir,$*)/equivalence.log 2>&1 || status=failed; \
	python3 syn/pnr_report.py $(BUILD)/pnr $* > $(call pnr_dir,$*)/report.txt 2>&1 || status=failed; \
	echo "pnr $*: $$status, logs in $(call pnr_dir,$*)"; test $$status = passed

# equivalence of a job's routed netlist with its source and the parameters of its layout, as the
# last step of pnr-JOB or alone on a layout already made
comma := ,
empty :=
space := $(empty) $(empty)
pnr_prove = EQCHECK_THREADS=$(EQUIV_THREADS) EQCHECK_SOURCES=$(lub_FILES) \
  EQCHECK_NETLIST=$(call pnr_dir,$(1))/results/asap7/$(call pnr_unit,$(1))/base/6_final.v \
  EQCHECK_STAGES=$(call pnr_dir,$(1))/synth/stages \
  tools/eqcheck.sh $(call pnr_dir,$(1)) \
  equivalence:$(call pnr_unit,$(1)):$(subst $(space),$(comma),$(strip $(call pnr_params,$(1))))
equiv-pnr-%:
	@$(call pnr_prove,$*)

# equivalence of each unit's netlist with its source, one job for each set of parameters in the
# default build, outside CI. The downlink queue manager as a whole needs nearly all of the budget, so
# its submodules and RAM wrappers are proved alone with the parameters that lub_qm gives them, and
# lub_qm then with these as black boxes (QM_DL_BOXES).
QM_DL_BOXES := lub_qm_holds,lub_qm_queues,lub_qm_copies,lub_qm_walker,lub_qm_count,lub_ram_1r1w
EQUIV_JOBS := merge_ul:lub_merge merge_dl:lub_merge:NUM_IN=2 rx_ru:lub_rx rx_du:lub_rx:DATA_W=512,PORT=8 \
  sched:lub_sched alloc:lub_alloc recfg:lub_recfg buf:lub_buf cls:lub_cls adm:lub_adm tx_ul:lub_tx \
  tx_dl:lub_tx:NUM_OUT=8,DATA_W=64,QUEUE_BASE=0,FIFO_CELLS=2 csr:lub_csr qm_ul:lub_qm \
  qm_dl_holds:lub_qm_holds:NQ=64,QUEUE_BASE=0 \
  qm_dl_queues:lub_qm_queues:NQ=64,COPIES=1,SLOTS=1024,STAMP_W=16 \
  qm_dl_copies:lub_qm_copies:NQ=64,SLOTS=1024,STAMP_W=16 \
  qm_dl_walker:lub_qm_walker:RET_DEPTH=32,COPY_PORTS=8 \
  qm_dl_count:lub_qm_count:CELLS=16384 \
  qm_dl_chain:lub_ram_1r1w:DEPTH=16384,WIDTH=17 \
  qm_dl_desc:lub_ram_1r1w:DEPTH=16384,WIDTH=127 \
  qm_dl_link:lub_ram_1r1w:DEPTH=16384,WIDTH=14 \
  qm_dl:lub_qm:NUM_OUT=8,QUEUE_BASE=0,MCAST_EN=1:$(QM_DL_BOXES)
EQUIV_THREADS ?= 4
EQUIV_PARALLEL ?= 1
equiv:
	@test -n "$(FLOW_HOME)" || { echo "equiv: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(BUILD)/equiv
	@EQCHECK_THREADS=$(EQUIV_THREADS) EQCHECK_PARALLEL=$(EQUIV_PARALLEL) tools/eqcheck.sh $(BUILD)/equiv $(EQUIV_JOBS) \
	  | tee $(BUILD)/equiv/results.txt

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
