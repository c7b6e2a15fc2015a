# line, branch and cover-point coverage under Verilator
COVERAGE_JOBS ?= $(shell nproc)

# throughput and throughput_gates_open, recfg_random and recfg_epoch_wrap take five to ten minutes each, drr_long about
# four minutes without instrumentation and reaches no RTL that sched_strict_drr does not, their
# runs with both egress streams (pre_throughput, pre_recfg_random, pre_drr_shares) as long, the other
# parameter sets of the unit testbenches left the line and branch figures unchanged, and the
# RAM tests build the macro path of synthesis, which the shipped builds do not use
COVERAGE_SKIP ?= throughput throughput_gates_open recfg_random recfg_epoch_wrap drr_long \
  pre_throughput pre_recfg_random pre_drr_shares \
  alloc_small alloc_medium alloc_two_banks \
  qm_ul qm_dl qm_ul_full qm_dl_full qm_dl_mcast qm_dl_mcast_slots16 qm_dl_mcast_full \
  sched_drr_no_shaper \
  tx_dl \
  $(notdir $(basename $(shell sed -n 's/^name=\(ram_[^ ]*\) .*/\1/p' dv/unit/ram/tests.list)))

.PHONY: coverage

coverage:
	@$(TIMED) python3 dv/coverage/coverage.py -j $(COVERAGE_JOBS) --skip $(COVERAGE_SKIP) \
	  && echo "coverage: passed" || { echo "coverage: failed"; exit 1; }
