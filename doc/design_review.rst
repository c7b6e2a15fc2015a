Design review
=============

The architecture was reviewed before design work by reviewers who had no part in it, working concrete cases through it step by step. A second review of the plan added the cases numbered R1 to R5, a review of the multicast copy budgets and of the remap holds of multicast destinations added M1 to M9, a review of frame preemption added P1 to P5, and a review of the time-aware gates added G1 to G5 in a table of their own. The tables keep each fault they could show, its severity, the change made, and the test or run that covers it. A test named here is described in the verification plan, whose known-issues list says which of them do not yet pass.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - An enqueue into a non-empty queue wrote the new descriptor and the tail's next link into one memory with one write port. With 64-byte frames that is 0.74 enqueues and 1.5 writes per cycle.
     - lost frames or throughput
     - A separate frame-link memory. The descriptor is written with the last cell and the link at enqueue.
     - all_ports (64-byte bursts into one queue), assertion that no memory takes two writes in a cycle
   * - 2
     - One commit swaps flow X from queue 66 to 67 and flow Y from 67 to 66. With whole queues held, each waits for the other. A pair whose old and new queue are the same held itself, and unnamed lossless flows in a held queue missed their residence bound.
     - hang, missed target
     - No queue is held. New-epoch frames of a remapped flow wait on a side list of their hold, which is appended to the new queue when the old queues pass their fences. A pair with the same old and new queue makes no hold, and a flow with a pending hold cannot be remapped again (HOLD_PENDING).
     - recfg_basic
   * - 3
     - A multicast frame left the old-epoch count when it entered a fan-out FIFO, before its copies were linked, so a unicast frame of a remapped flow could overtake an old copy and staging could reopen while old copies still read the old bank.
     - reorder
     - No fan-out queue. Each RU port has its own copy memories and all copies are linked in the enqueue cycle.
     - remap_unicast_group, recfg_holds, mcast_remap_to_unicast and mcast_remap_to_group over 40 frame mixes each with every copy checked against its members (make mixes)
   * - 4
     - A lossy multicast flood to eight ports filled the fan-out FIFO and copy pool, after which lossless multicast frames were dropped at their first cell without XOFF, and lossless copies waited behind many lossy ones.
     - lossless loss, missed target
     - Copies are linked in the enqueue cycle, and a refused lossy copy never blocks a lossless one. Each RU port admits copies against a copy reservation and copy headroom for lossless copies, whose headroom raises XOFF, and a lossy copy threshold. A copy outside copy headroom leaves a free descriptor for each copy the headroom can still take, and the copy state also rises at the XOFF threshold of PP_THRESH.
     - adm_smoke (copy budgets at the unit), no top-level test yet
   * - 5
     - A flush through the scheduler never selects a disabled or paused queue, so a drain hung. A discard walk that freed a multicast frame's cells while another member's copy was queued freed them twice, and a group whose only enabled member was drained leaked its cells.
     - corruption, hang
     - A flush splices the queue onto the discard list whatever its eligibility, and the walker has its own chain-memory port. A flushed copy only counts as a read. The copy count is fixed at the first cell, and a frame with no member is dropped.
     - drain_port, review_mcast_drain, mcast_drain_applied, qm_dl_mcast, and the drain tests with copies pending over 40 frame mixes each with every copy checked against its members (make mixes)
   * - 6
     - A reservation grown from 500 to 1,500 was used at once while lossy queues held the pool's shared space, so the group took cells that other budgets owned, the free list ran dry and the merge stalled every port without XOFF.
     - lossless loss, stall
     - Admission uses the carved amount for a growth and the new value for a shrink.
     - review_partition_change, adm_smoke
   * - 7
     - A selected frame was treated as started. An idle RU port selected a lossy 9,216-byte frame one cycle before a lossless frame became eligible, and a 100G port kept ten small lossy frames selected ahead of a lossless one.
     - missed target
     - A frame starts when its first cell read is issued. Selected frames wait in a FIFO per queue, strict first, and strict selection is not gated by the look-ahead.
     - residence
   * - 8
     - Eight RU ports ending 129-byte frames together close 16 cells in two cycles, so the last cell waits 15 cycles in the merge against 8 in the budget.
     - missed target
     - The budget gives the merge 16 cycles, 35 in total.
     - residence (aligned 129-byte frames)
   * - 9
     - A drain of a port with 100 or more cells queued could not cross within 1,300 cycles while crossing included the flush.
     - missed target
     - Crossing is separate from the return of cells, and APPLIED_EPOCH waits for both. Both are measured.
     - recfg_basic, drain_port
   * - 10
     - The last two free cells in one bank, or free cells only in a bank being read, could not be granted, and alternating reads of one bank could refuse writes for 144 cycles.
     - missed target, ingress overflow
     - One write holding register per direction, whose write takes its bank in the next cycle ahead of reads. Refill of one pointer per cycle per bank.
     - alloc_small, alloc_two_banks, alloc_full
   * - 11
     - After a register-domain reset the bridge could take a stale acknowledge for a new request.
     - wrong register access
     - A four-phase handshake in which each side is held idle while either domain is in reset.
     - csr_regs, reset_reg_mid_access
   * - 12
     - An abort during a pending commit would undo entries of the bank in use.
     - corruption
     - Abort is refused while a commit is pending.
     - cls_basic, csr_regs
   * - R1
     - A changed PCP entry, or a flow's first or last flow entry, moves frames that miss the flow table to another queue with no hold, so a lossless flow is reordered.
     - reorder
     - A changed PCP entry makes a hold keyed by port and PCP, and an added or removed flow entry takes the PCP fallback queue as its old or new queue.
     - review_pcp_remap
   * - R2
     - A selected but unstarted lossless frame ignored a later pause, and a port drain missed it because it had left its queue, so its cells leaked.
     - flow-control violation, leak
     - Pause and enable are checked again when a frame starts. A selected frame of a disabled port or flushed queue is returned and its cells freed.
     - pause_mid_frame, drain_port, review_pause_after_select
   * - R3
     - A lossy multicast copy refused after the copy count was fixed left the read count short, so the frame's cells were never freed.
     - leak
     - The copies are decided at the first cell and the copy count is taken from the admitted members.
     - review_mcast_drain, qm_dl_mcast_slots
   * - R4
     - With the free cells all in one bank, both directions writing into it need more than one write per cycle, so a held cell could be overwritten.
     - corruption
     - Grants are steered by each bank's free-cell count so that free cells stay spread, and when they are truly concentrated the write path stalls instead of overwriting.
     - alloc_small, alloc_two_banks, buf_conflicts
   * - R5
     - After a core reset, the tail of an ingress frame cut by the reset was taken as a whole frame and forwarded.
     - corruption
     - After each core reset every ingress port discards beats up to and including the first tlast.
     - review_reset_cut_frame, reset_core_mid_traffic
   * - M1
     - RU port 0 has COPY_RESV 100, COPY_HEADROOM 100 and COPY_LOSSY 824, and holds 824 lossy and 50 lossless copies. Software lowers COPY_LOSSY to 324 and raises COPY_RESV to 600. The next 150 lossless copies go to the reservation with no XOFF, and the 151st finds 1,024 copies held and is refused.
     - lossless loss
     - A copy outside copy headroom is taken only while the port's reservation and lossy copies plus COPY_HEADROOM stay below 1,024, so the unused copy headroom is always backed by free descriptors, and the review case goes to copy headroom and raises XOFF before any refusal.
     - adm_smoke
   * - M2
     - A port or queue disabled while a remap hold stands keeps the frames and copies parked for it on the hold, so after the wait its COPY_USED is not zero and FREE_CELLS is below 16,384 until the hold's old queue is released.
     - wrong register value, cells not returned
     - The application also waits until every hold that stands with a disabled queue among its new queues has ended, so its parked frames and copies are appended and flushed first.
     - drain_with_standing_hold, csr_regs (the application waits for the hold), recfg_holds (which holds are waited for)
   * - M3
     - One commit removes a flow entry and stages a PCP entry of the same port. The rule against a PCP entry over a flow hold covers holds from earlier commits only, so the flow's newer frames can reach a new fallback queue ahead of its older frames.
     - reorder
     - The new destinations of a removed flow entry are read from the port's PCP table as staged for the commit, which the commit check completes from the PCP rows of the log before it reads the flow rows.
     - hold_removal_staged_pcp, recfg_holds (a removal committed with a PCP entry of its port)
   * - M4
     - A flow entry is removed while the port's PCP entries name several destinations. The removal gets no hold, and the flow's newer frames can pass older ones queued in a paused queue.
     - reorder
     - A removal gives one hold for each distinct destination of the port's staged PCP entries, keyed by the flow and the set of PCPs that name it, and each counts against REMAP_FULL. A hold of a removal parks only the frames whose PCP is in its set.
     - hold_removal_split, recfg_holds (holds, sets and REMAP_FULL), qm_ul and qm_dl (parking by PCP set)
   * - M5
     - The fences of a hold count the frames of every flow in its old queues, so a lossless flow held behind a lossy round-robin queue of 500 large frames stays parked for about 97,000 cycles.
     - missed target
     - None. The residence bound of the specification is stated without a remap hold on the frame's flow, and the time a hold stands is stated in the specification (Remap holds). Listed as a known issue.
     - recfg_random measures the holds
   * - M6
     - Whether a frame parked on a hold counts as enqueued for crossing, completion and the drain point was not stated. Read literally, a hold whose old queue stays paused would keep its port from ever crossing.
     - ambiguity
     - The specification now defines a frame's outcome as its enqueue, its wait on a hold, or its drop, as built.
     - recfg_epoch_wrap
   * - M7
     - Copies parked on a hold for a long time would keep the order stamp of the parking cycle, and be taken as older than unicast frames enqueued while they waited.
     - reorder
     - No change needed. The first copy of a spliced side list takes the stamp of the release cycle, and the copies behind it inherit it.
     - remap_unicast_group, remap_removal_group
   * - M8
     - A drained port's multicast cells are still held by the copies of another member port, so the stated return of a drain's cells could not be met, and application could wait on another port's pause.
     - ambiguity
     - The specification states that application waits for the disabled port's copies to be flushed and counted, not for cells held by other members, and that the return bound covers cells whose last copy is flushed.
     - mcast_drain_applied, mcast_drain_depth
   * - M9
     - With the first reset copy budgets (COPY_RESV 1,024, COPY_HEADROOM 0, COPY_LOSSY 1,024) a paused member port could fill with lossless copies from both DU ports below the cell XOFF threshold, and the next was refused with no XOFF.
     - lossless loss
     - The reset budgets are now 512, 256 and 256, and the copy state of XOFF is also set when PP_COPIES reaches the XOFF threshold of PP_THRESH.
     - adm_smoke
   * - P1
     - Flow f is remapped between two preemptable queues of port 8. The fence passes when f's last old frame starts. Express traffic then holds that frame mid-way, a PREEMPT write moves the new queue to the express stream, and f's first new frame goes out whole before the old one ends.
     - reorder
     - The fences of a remap hold count frames that have ended on the wire, been returned or been flushed, so either queue may change stream while the hold stands.
     - pre_remap_stall, pre_recfg_random, recfg_fence_end
   * - P2
     - A queue moves from the preemptable to the express stream after the MAC has taken the last beat of its frame F1 with bytes still to send. An express frame of another queue then preempts F1, and the queue's next frame F2 passes the rest of F1.
     - reorder
     - The interface requires that the MAC merge sublayer never preempts a frame whose last beat it has accepted, so a frame has ended once its last beat is taken. The testbench's MAC model follows and asserts this rule.
     - pre_early_last
   * - P3
     - A lossless strict priority set preemptable waits without limit behind a backlogged lossy express priority, and a paused lossless preemptable frame selected ahead of another lossless frame blocks it.
     - missed target, hang of an unpaused priority
     - Strict queues always use the express stream, and the per-queue selected-frame FIFOs stay, so pause holds back only its own queue on either stream.
     - pre_strict_pause
   * - P4
     - With the MAC not preempting, a started 9,216-byte preemptable frame and a started lossy express frame both delay a lossless express frame by about 2,360 cycles, where the bound allows 1,222.
     - missed target
     - An ACTIVE bit per port, set by software from the MAC's verification, without which the port uses its express stream alone. The bound keeps its form, and cycles in which the MAC holds the express tready low while a beat is offered are added as MAC time.
     - pre_no_preempt, pre_frag3
   * - P5
     - A commit names a 25G port while a 9,216-byte preemptable frame is preempted by a 9,216-byte express frame. Both streams reach a frame boundary only after about 2,360 cycles, and under steady express load never.
     - missed target
     - Egress crossing needs only the express stream at a frame boundary, the preemptable stream counts as crossed at the commit, and for a disabled port APPLIED_EPOCH also waits until no frame is open on either stream.
     - pre_commit_25g, pre_drain, recfg_open_wait

Review of time-aware gates
--------------------------

The review of the time-aware gates worked cases through the gate control lists, the changes, the gate check and hold. Every case was fixed in the design except the tail of a preemptable frame that express frames push past its close, which is the behaviour of IEEE 802.1Qbu and is stated in the specification instead.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - On a 25G port the old list keeps all gates open, and the new list opens gates 0 to 6 for 100 ns and then gate 7 alone for 20 µs. A 9,216-byte priority-0 frame checked 50 ns before the change fits the old list and runs 2.8 µs into the control window. With a base time in the past the change came a few hundred ns after CONFIG_CHANGE, so a frame started just before the write overran too. A backward time step lengthened the current entry, and every frame passed the check until the restart time was known.
     - frame in a closed window
     - While a change is pending the room of an open gate runs only to the change time, and only a gate that entry 0 of the new list opens adds that list's open run. Until the change time is known, the request time plus the lead counts as a close. The lead covers the unit's own work, HOLD_ADVANCE, and the wire time of the longest frame behind a full egress FIFO with the allowance. A time step restarts the running list as a change with its base time in the past, and the gates keep their state until then.
     - gate_review_g1 (each case with a 9,216-byte frame at the last moment, on a 25G and a 100G port)
   * - G2
     - On a 100G port, list L1 opens gate 3 for 1 µs for lossless queue 67. A selected 9,216-byte frame waits for the next window, and then list L2 opens gate 3 for 500 ns only. The frame was tested for length only when it reached the head, so the queue stopped for good with XOFF up, and later lossless frames too long for the window were dropped although no change named their flows.
     - hang, lossless loss
     - Each head is tested in each cycle against the longest open run of its gate, with the margins of the start check. A frame too long for any window is never dropped. It starts when its gate is open and its stream idle, and is counted in GATE_OVERRUNS with an interrupt. SHORT_GATES shows each gate whose longest run cannot hold the longest frame.
     - gate_review_g2 (this case, and RATE lowered under a waiting frame, which leaves and is counted without a drop or a hang)
   * - G3
     - Port 0 has preemption ACTIVE and priority 1 preemptable. A 9,216-byte priority-1 frame starts 200 ns before a set-and-hold control window, because only HOLD_BYTES had to fit. Hold falls at a set-and-release entry that opens gate 6 alone, and the remaining 8,600 bytes of the frame go out while gate 1 is closed.
     - frame in a closed window
     - The HOLD_BYTES relief applies only when the gate is open in the set-and-release entry that ends the hold and the rest of the frame fits the open run from that release, which the pass stores. A tail pushed past its close by express frames that preempt it is allowed, and a window that must be free of preemptable data is given set-and-hold.
     - gate_review_g3 (this case with and without the reopened gate, and express bursts into preemptable frames near their close)
   * - G4
     - With HOLD_ADVANCE 150 ns and entries of 800 ns set-and-release, 100 ns set gates and then set-and-hold, hold must rise during the first entry, but only the current and next entries were in registers. A cycle time that cut the last entry to 1 ns also left too little time to prefetch entry 0 behind it.
     - frame in a held window
     - The pass stores, per entry, the time from its end to the start of the next set-and-hold entry. Entry 0 of the running and of the pending list is kept in registers.
     - gate_review_g4 (this list, and a cycle time that cuts the last entry to under one clock, on all ten ports at once), gate_unit_hold
   * - G5
     - On a 25G port, lossless priority 6 waits from time 0 for its gate to open at 1,000 ns. At 990 ns a 9,216-byte priority-0 frame starts, since gate 0 stays open. The lossless frame leaves at about 3,960 ns against a bound of about 1,100 ns.
     - missed target
     - While a strict queue's frame waits for its gate, a lower-class frame on the express stream starts only if it ends before that gate next opens. The schedule time is added to the residence bound, which otherwise keeps its form.
     - gate_review_g5 (this case with the residence check), and gate_windows_full_load (a known issue of the verification plan)
