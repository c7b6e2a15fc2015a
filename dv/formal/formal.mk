# formal proofs of the allocator, admission, the queue manager, the transmit streams and the gate
# check, longest first
FORMAL_JOBS ?= $(shell nproc)
FORMAL_ORDER := qm_mcast/qm_mcast_cover qm_mcast/qm_mcast_heads qm_mcast/qm_mcast_lists \
  qm_mcast/qm_mcast_last adm/adm_return adm/adm_budgets qm/qm_walker qm/qm_order \
  qm_mcast/qm_mcast_sum qm/qm_holds_lists qm/qm_holds_pcp_lists qm/qm_holds_removal_lists \
  qm/qm_ownership qm/qm_heads qm/qm_holds_removal_order adm/adm_small_lossless qm/qm_holds_held \
  qm/qm_holds_order qm/qm_holds_pcp_order gate/gate_fits gate/gate_wait gate/gate_clear \
  gate/gate_overrun preempt/preempt_streams qm/qm_holds_restore_cover \
  qm/qm_holds_removal_cover \
  qm/qm_holds_restore_lists qm/qm_holds_restore_order qm/qm_holds_side alloc/alloc_banks4 \
  qm/qm_holds_cover qm/qm_holds_pcp_cover qm/qm_holds_pcp_held alloc/alloc_banks2 \
  adm/adm_small_qmin adm/adm_small_pp adm/adm_small_headroom adm/adm_small_returns \
  adm/adm_small_cover preempt/preempt_cover gate/gate_closed gate/gate_cover \
  qm/qm_holds_removal_side adm/adm_small_limits \
  adm/adm_small_resv \
  qm/qm_cover adm/adm_cover qm/qm_holds_removal_park qm/qm_holds_pcp_side adm/adm_small_charges \
  qm/qm_holds_release qm/qm_holds_removal_held qm/qm_holds_pcp_release qm/qm_holds_park \
  qm/qm_holds_pcp_park qm/qm_held alloc/alloc_cover qm/qm_holds_removal_release qm/qm_release \
  qm/qm_memory alloc/alloc_start
FORMAL_LISTED := $(wildcard $(patsubst %,dv/formal/%.sby,$(FORMAL_ORDER)))
FORMAL_PROOFS := $(FORMAL_LISTED) $(filter-out $(FORMAL_LISTED),$(sort $(wildcard dv/formal/*/*.sby)))

.PHONY: formal

formal:
	@$(TIMED) dv/formal/run.sh $(or $(BUILD),build)/formal $(FORMAL_JOBS) $(FORMAL_PROOFS)
