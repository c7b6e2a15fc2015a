Lubumbashi-TM verification plan
===============================

The top-level testbench drives every port of ``lub_top`` and checks what comes out against a transaction-level reference model written from the Lubumbashi-TM interface specification and its register map. It knows the block only through its ports and registers. The same testbench compiles for the full build and for the lean build (MCAST_EN, SHAPER_EN and HIST_EN at 0), and it runs on the simulator and on Verilator 5.052, which is used for line and branch coverage.

Testbench
---------

The top module ``tb`` instantiates ``lub_top`` with the three build parameters, a core clock of 2.5 ns and an asynchronous register clock of 7 ns. Every run starts the design from a random state and runs with assertions on. The components are classes in ``lub_tb_pkg`` on virtual interfaces.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Function
   * - ``lub_port_if``
     - One per port: ingress and egress AXI4-Stream, pause input and XOFF output, sized for the 512-bit ports.
   * - ``lub_ingress_driver``
     - One per port. Sends frames at line rate with 20 bytes of wire overhead per frame (7.8125 bytes per cycle on RU ports, 31.25 on DU ports), or faster for stress. Honours tready and, when asked, XOFF of the frame's priority at frame starts. Inserts idle beats inside frames.
   * - ``lub_egress_monitor``
     - One per port. Collects frames, checks tkeep and tuser beat by beat, and drives tready, always high by default and random in backpressure runs.
   * - ``lub_pause_driver``
     - Drives the pause inputs and records every change for the pause checks.
   * - ``lub_apb_driver``
     - APB4 transfers and the register calls ``reg_read``, ``reg_write``, ``read_counter``, ``stage_flow``, ``stage_pcp``, ``abort_staging``, ``commit`` (returns the epoch or the error with OVER and OVER_INDEX) and ``wait_applied``.
   * - ``lub_frame``, ``lub_frame_sequence``
     - Constrained frames: sizes 64 to 9,216 bytes with 64, 65, 127 to 129, 256, 1,518 and 9,215 to 9,216 weighted, tagged and untagged, eCPRI flow identifiers, runts, oversize frames, tuser errors, three kinds of tkeep fault and idle beats. Bytes and beats are built in ``post_randomize``.
   * - ``lub_pause_sequence``, ``lub_recfg_sequence``
     - Random pauses of chosen priorities, and random remaps of planned flows as stage, commit and wait calls.
   * - ``lub_model``
     - The reference model in ``dv/model``.
   * - ``lub_scoreboard``
     - Compares every egress frame, drop and counter with the model.
   * - ``lub_coverage``
     - The covergroups of the cover points below.
   * - ``lub_env``
     - Builds and starts the components, resets, register calls checked against the model, configuration plans, drain, counter and empty-buffer checks, and a watchdog that stops a run after 20,000 cycles without progress or past its cycle limit.

Each frame carries the ingress port and a unique frame number in its source MAC address, so that every egress frame is matched to its stimulus. After every core reset each ingress driver sends one short frame first, which the model expects to be discarded and counted in RX_ERRORS.

Reference model
---------------

``lub_model`` holds the registers, both table banks, the staging log and the epoch. It checks and parses frames (tkeep, tuser, runt, oversize, VLAN tag, PCP and flow identifier), classifies them under the tables of their epoch (flow table by buckets of four ways and the 16-entry CAM, PCP fallback, enables, direction, multicast members), and charges their cells to the budgets in the order of the interface specification: queue minimum, group reservation, pool shared space against alpha times the free shared cells, and port-priority headroom. It returns the charges when the last copy of a frame leaves or is flushed, and keeps the lossless occupancy and the XOFF state of every port-priority. It decides each multicast copy against the copy reservation, copy headroom and lossy copy threshold of its member port, holds the copy until it leaves or is flushed, and keeps PP_COPIES and the copy state of XOFF of every DU port-priority. It predicts the error of every staging command (FULL, LOG_FULL, BUSY, ARG, ABSENT) and commit request (BUSY, UNNAMED_PORT, OVERCOMMIT with OVER and OVER_INDEX, REMAP_FULL), serves deficit round robin on recorded frames, and gives the residence-time bound of a lossless frame.

Checks
------

* Every egress frame is a frame that was sent, with the same bytes, on a port its classification allows, and not twice on one port. Every copy of a multicast frame comes from the classification of its first copy, and the frame must send as many copies as that classification gives.
* Frames of one ingress port leave each queue in their arrival order, and frames of one flow leave each port in their arrival order. A frame the model expects to be admitted and that another frame of its queue overtakes is reported as lost.
* The residence time in tuser equals the cycles from the acceptance of the last ingress beat to the first presentation of the first egress beat.
* A lossless frame in a strict queue leaves within its bound: 40 cycles plus the port time of the lossless frames that were on the port or ahead of it, plus the port time of the longest lower-class frame on the wire after it arrived. The check is skipped while the port is paused or backpressured.
* No frame of a priority starts while that priority was paused for the whole time in which the frame could have started.
* Egress tkeep is all ones except on the last beat, tuser is zero after the first beat, an egress beat is held until taken, and no ingress port is ready during a core reset (assertions in ``tb``).
* After the traffic has drained, every frame the model admits has left, and the counters RX_FRAMES, RX_BYTES, RX_ERRORS, RX_DROPS, TX_FRAMES, TX_BYTES, ENQ_FRAMES, DEQ_FRAMES, DROP_FRAMES and ENQ_BYTES match the model, and FREE_CELLS, CHARGED_CELLS, QUEUE_DEPTH and QUEUE_FRAMES show an empty buffer.
* Register read-back of configuration registers matches the model, and so does STAGE_STATUS.LOG_COUNT after every staging command.
* The residence-time histogram bins match the stamps of the frames sent, by class, in the tests that end with the common close (smoke, pause_mid_frame, shaper, stage_errors). They read zero in the lean build.
* No XOFF bit of a lossy class is ever set.
* No copy leaves a port that the model refuses it for certain, and COPY_DROPS lies between the copies refused for certain and those that may have been refused.

Where the order is free
-----------------------

The interface specification leaves some outcomes open, and the model then accepts any of them.

* A frame whose first beat falls between the write of COMMIT and the reading of its result may take either epoch. Its classification is taken from the epoch whose queue keeps the order.
* Frames of different ingress ports that meet in one queue may leave in either order, so order is checked per ingress port and per flow only.
* A copy is decided in the model at the end of its frame and held until it has left the port, while the design decides it at the first cell and holds it until it is selected. A copy is therefore taken for certain only with a margin of 2 copies under its budgets, and refused for certain only with a margin of 4 copies over them after every copy that may have been refused is set aside. Otherwise either outcome is accepted, and such a copy is held in the model until it leaves or, after a drain, is settled as refused. The copy tests check exact counts that their own stimulus gives.
* The cells of a frame are charged when its last beat has been received and returned when its last copy has left the port, so the model holds cells longer than the design. A frame is expected to be admitted only if it also fits with a margin of 16 cells on every budget. Otherwise either outcome is accepted, and a frame that never leaves is counted as dropped by admission.
* A lossless frame that begins in a commit window may take either epoch, so its residence bound is checked only when every queue it may have taken on its port is lossless, strict and not held.
* Admission decides cells in arrival order, so a lossy frame is expected to be admitted only if it still fits after every other frame still arriving when it ends has taken, in the same pool and queue, every cell it could have received by then (one beat a cycle, at most its length). A lossy frame that fits only without those cells may be dropped, and either outcome is accepted for it as above.
* A frame of a flow remapped in the same epoch may wait in a hold while other frames of its new queue pass it, so per-queue order and the residence bound are not checked for it. Per-flow order is checked, and remaps keep the flow on its egress port.
* A remap whose new destination reaches several queues may or may not make a hold, so the model treats the frames of such a key as possibly held until the hold is seen to end, and never expects HOLD_PENDING from it for certain. It does not count such holds toward REMAP_FULL.
* The share of each deficit round-robin queue is compared with its weight and with the model serving the same frames, not the cycle-level order of the queues.
* XOFF must rise within 64 cycles of the beat that completes the cell reaching the threshold, never before it. Its fall is checked only after the drain.
* Counters that the specification leaves open take a range: RX_FRAMES and RX_BYTES may include the discarded fragment after a reset, RX_BYTES of an oversize frame may stop at the cut and that of a tkeep-fault frame at the fault, and RX_DROPS and DROP_FRAMES may count bad frames that reached admission and classification drops of a unicast entry.

Tests
-----

Every test is a line in ``dv/tb/tests.list`` with a fixed seed. It prints ``TEST PASSED`` only when every check passed and uses ``$error`` for each mismatch.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - smoke_ul, smoke_dl
     - PCP and flow entries staged and committed, then frames of eight sizes from RU port 0 to both DU ports, and from DU port 8 to two RU ports.
     - Counters and an empty buffer.
   * - all_ports
     - All ten ports at once in both directions, random sizes, flows spread over all queues, four multicast groups.
     - No admission drop, every counter of every port and queue.
   * - bad_frames
     - Each fault between good frames of every size class on an RU and a DU port, and random faults with idle beats on two more ports.
     - RX_ERRORS and RX_DROPS, good frames intact and in order.
   * - sched_strict_drr
     - Two strict queues and four round-robin queues with quanta 256 to 1,024 on DU port 8, loaded while paused and then released.
     - Strict queues first in priority order, round-robin shares within 2 % of the weights and of the model.
   * - pause_mid_frame
     - Priority 5 paused while a 9,216-byte frame of it is on the wire, on a DU and on an RU port, then random pauses on DU port 9.
     - The frame on the wire ends whole, no frame of the paused priority starts, other priorities continue.
   * - xoff_headroom
     - A lossless class with a 64-cell reservation and 200 cells of headroom, its egress priority paused, 9,216-byte frames from a partner that honours XOFF.
     - XOFF timing, PP_CELLS, HEADROOM_USED, PORT_XOFF, QUEUE_DEPTH and POOL_USED against the model, XON after the drain, no lossless drop.
   * - reset_core_mid_traffic
     - Core reset alone while all ports carry traffic, then configuration and traffic again.
     - PSLVERR during the reset, epoch 0 and a free buffer after it, counters of the new era.
   * - reset_reg_mid_access
     - Register-domain reset alone in the middle of a write and of a read, with traffic running.
     - Configuration, traffic and counters unchanged.
   * - access_after_reset
     - Accesses in the first register cycle after a register reset and after a core reset, and frames presented in the first cycle after each.
     - ID and written values read back, PSLVERR and no effect before INIT_DONE after the core reset, the first frame after the core reset discarded, later frames delivered.
   * - throughput
     - Both directions at line rate with random sizes, each RU port feeding one DU port, for a warm-up of 5,000 cycles and a window of 100,000 cycles.
     - Delivered over offered bytes per port in the window, no drop.
   * - residence
     - A lossy 9,216-byte frame just ahead of a lossless frame on an idle RU port, at 16 gaps, then eight RU ports flooding DU port 8 with 64-byte lossy frames beside lossless frames.
     - Residence bound of every lossless frame, no lossless drop.
   * - recfg_basic
     - Remaps of one flow under load, 16 random remaps, BUSY, UNNAMED_PORT, three OVERCOMMIT cases, REMAP_FULL, and remaps on four ports under load. A flow is remapped again only after the frames its last hold fenced have left, so HOLD_PENDING is not expected.
     - Returned errors, epochs, CROSS_TIME within 1,300 cycles, per-flow order, no lossless drop.
   * - shaper
     - A queue shaper of 5 bytes a cycle on DU port 8 and a port shaper of 10 bytes a cycle on DU port 9, each with a backlog released from a pause.
     - Wire bytes (length plus 20) over 16,000 cycles within 2 % of the rate, then the shapers turned off.
   * - stage_errors
     - ARG, ABSENT, a bucket and the CAM filled up to FULL, the log filled up to LOG_FULL, abort, then the same keys staged, committed and used.
     - Every returned error and LOG_COUNT against the model, IRQ_STATUS and ``irq_o`` for stage and commit errors and an applied commit, frames on the new entries.
   * - drain_port
     - RU port 3 paused with frames and multicast copies queued, disabled by a commit, traffic to and from it while disabled, then enabled again.
     - Zero QUEUE_DEPTH and 16,384 FREE_CELLS after the wait, flushed frames never sent, XOFF low.
   * - lean_smoke, lean_all_ports
     - Both smoke directions, and all_ports, on the lean build.
     - As the full build, with multicast frames dropped.
   * - recfg_refusals
     - A flow key and a PCP key staged again while their holds stand, an abort of a full log and a staging command each followed at once by a commit, writes while CHECKING is set.
     - HOLD_PENDING and STAGING with EPOCH and LOG_COUNT unchanged, COMMIT_ERROR, PSLVERR while CHECKING is set.
   * - pending_watermark
     - Paused queues filling pool 0, a minimum and a reservation grown into a full pool, a minimum shrunk below its occupancy.
     - QUEUE_WATERMARK and POOL_WATERMARK against the peak, QMIN_PENDING, RESV_PENDING and PART_PENDING set and then clear.
   * - apb_access
     - Partial writes, PPROT values, unmapped, read-only and write-only addresses.
     - Read-back values, PSLVERR with zero read data, IRQ_STATUS cleared only through its byte lane.
   * - histogram_clear
     - Traffic at bin widths 4, 0 and 100, and paused frames that exceed 1,500 cycles.
     - Bins against the egress residence times, after a clear of one bin and of one class.
   * - mcast_flood
     - Both DU ports at line rate into six groups that cover every RU port, with copy budgets that refuse a copy only at 1,024 copies.
     - Every copy delivered once and in order, counters, an empty buffer afterwards.
   * - mcast_drain_depth
     - Sixteen copies each on paused RU ports 0 and 1, then port 0 drained while port 1 stays paused.
     - COPY_USED, COPY_LOSSY_USED, QUEUE_FRAMES and MC_CELLS against the frames sent, zero QUEUE_DEPTH on the member queues throughout, zero COPY_USED[0] after the drain while port 1 holds its copies, every copy of port 1 delivered, zero COPY_USED and MC_CELLS at the end.
   * - mcast_drain_applied
     - Sixteen frames of ten cells with copies on paused RU ports 0 and 1, then port 0 drained while port 1 stays paused.
     - The commit applied with port 1 still paused, and then zero QUEUE_DEPTH and QUEUE_FRAMES on port 0, zero COPY_USED[0], 16 copies on port 1, 160 cells in MC_CELLS and 16,224 in FREE_CELLS, then every copy of port 1 delivered and 16,384 free cells at the end.
   * - ingress_order
     - Eight RU ports into one queue, first into a paused lossless queue, then lossy at line rate.
     - Frames whose last beats are more than 40 cycles apart leave in arrival order.
   * - remap_flow_removal
     - A flow's entry removed while its frames wait in a paused queue, more frames of the flow sent among other frames of its port and PCP, then the flow given an entry again while its frames wait in the paused fallback queue.
     - No newer frame of the flow leaves while the old queue is paused, and every frame arrives in order after the pause is released.
   * - recfg_fence_at_start, recfg_flow_over_pcp_hold, recfg_epoch_wrap
     - The counterexamples of the protocol models: an old frame caught selected but not started behind a pause when its flow is moved to a strict queue, a flow's first entry staged while a PCP hold of its port stands, and 32,769 commits while a hold stands.
     - The old frame leaves first, the flow entry is refused with HOLD_PENDING until the hold ends, and the last commit is refused with BUSY, with the parked frame kept behind the old one.
   * - recfg_pcp_fallback_held
     - A flow's entry removed under load on five other RU ports while its older frames wait in a paused queue, then the PCP fallback of its port moved while the hold of the removal stands, and moved again after the hold has ended while the flow's frames wait in the paused fallback queue.
     - The move is refused with HOLD_PENDING with EPOCH and APPLIED_EPOCH unchanged, no newer frame of the flow leaves while older ones wait, every frame of the flow arrives in order, and the move is accepted once the hold has ended.
   * - remap_unicast_group, remap_removal_group
     - A downlink flow moved under load from a queue of RU port 0 to a group of RU ports 0 to 2 while its older frames wait behind a pause on port 0, then from the group to a queue of RU port 1 while its older copies wait behind a pause on port 1, and a downlink flow whose entry is removed while its older frames wait behind a pause, so that it falls back to a PCP entry that names a group.
     - No newer frame or copy of the flow leaves any member port while older ones wait, every frame and copy arrives, and the flow's order holds on each egress port.
   * - remap_port_move, remap_idle_old_queue
     - An uplink and a downlink flow moved to another egress port behind a backlog, and a move whose old queue is already empty.
     - The old port's frames leave first, the new port starts within 64 cycles of the old port's last frame, and a hold with an idle old queue ends without more traffic.
   * - mcast_remap_to_group, mcast_remap_to_unicast, mcast_remap_overlap, mcast_remap_removed_fallback
     - A DU flow with a backlog behind paused priorities is remapped while both DU ports send at 90 % of line rate and every RU port at line rate: from a unicast queue to a group, from a group to a queue of one member, from a group to an overlapping group with a change of class and then without, and by the removal of its flow entry when the PCP fallback is a group.
     - No frame of the flow that began after the commit leaves a paused port while older ones wait, per-flow order on every member port from the scoreboard and from the wire, no lossless drop, counters and an empty buffer.
   * - mcast_residence_8
     - A lossless frame to a group of all eight RU ports, 22 frames of 11 sizes with every egress idle, then 40 frames among lossy traffic at line rate on every port.
     - Every copy checked against its residence bound, and the spread between the first and last copy of a frame (``METRIC mcast_residence_8_copy_spread``).
   * - mcast_drain_loaded
     - RU port 5 paused with copies of four groups and unicast frames queued, drained by a commit while the other RU ports send at line rate, frames to it while disabled, then enabled again.
     - Zero QUEUE_DEPTH of the port's queues after the wait, 16,384 FREE_CELLS once the load stops, and the cycles from the end of the commit call to the applied epoch (``METRIC mcast_drain_return_cycles``).
   * - mcast_lossless_paused_member
     - Lossless multicast frames from a partner that honours XOFF into a group of three RU ports, one of them paused, with a copy reservation of 32 and a copy headroom of 64 on the paused port and the cell XOFF threshold out of reach, beside lossy traffic.
     - XOFF of the DU port-priority rises and stops the partner, COPY_USED, PP_COPIES and PORT_XOFF against the model while paused, no copy refused and no LOSSLESS_DROP, XOFF falls after the release, every copy delivered.
   * - mcast_lossy_slow_member
     - Lossy multicast frames into a group of four RU ports whose port 3 has a lossy copy threshold of 16, first with port 3 paused, then with it taking 3 % of the beats offered.
     - The other members send every frame, port 3 takes exactly the first 16 copies while paused, COPY_USED, COPY_LOSSY_USED, COPY_DROPS, MC_CELLS, FREE_CELLS and QUEUE_DEPTH while the copies are held, and COPY_DROPS equal to the copies port 3 did not send when slow.
   * - mcast_buffer_exhaust
     - 9,216-byte frames from both DU ports into four groups of two RU ports, every member paused, until admission drops them.
     - Fewer than 1,024 free cells, MC_CELLS equal to CHARGED_CELLS and zero QUEUE_DEPTH of the charged queues while full, admission drops and their counters, every admitted copy delivered after the release.
   * - recfg_random
     - Random stage-and-commit operations of one to three flow or PCP entries, with random extra named ports, under line-rate load on all ten ports (``+RECFG_OPS``, 500 in the test list).
     - Crossing time, no lossless drop, per-flow order and counters.

The review tests add directed cases: review_pcp_remap (a PCP entry remapped from a paused queue to another queue under traffic, and a flow on the PCP fallback given its first flow entry, with arrival order checked on the egress port), review_pause_after_select (a lossless frame taken from its queue behind a 9,216-byte frame on the wire, then its priority paused 40 cycles after its last beat with more than 7,000 bytes of the long frame still to go, or the port disabled by a commit instead), review_mcast_drain (multicast copies waiting on a paused port while another member port is drained), review_reset_cut_frame (a core reset in the middle of a 9,216-byte frame, the tail sent after the reset and counted in RX_ERRORS, then normal frames) and review_partition_change (lossy traffic filling pool 0 while one reservation grows and another shrinks below its occupancy, RESV_PENDING set and then clear, no lossless drop).

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - Target
     - Measurement
     - Test
     - Last result (``make test``)
   * - 100G egress at 99.5 % or more of offered load
     - Bytes of frames first presented on the DU port in a 100,000-cycle window over bytes of frames for that port whose last beat was received in it (``METRIC throughput_du_min``)
     - throughput
     - 1.0000
   * - Residence bound per lossless frame
     - The scoreboard bound, worst margin in cycles (``METRIC residence_worst_margin``)
     - residence
     - 19 cycles to spare
   * - Commit effective within 1,300 cycles
     - CROSS_TIME of each named port after the wait (``METRIC cross_time_portN``)
     - recfg_basic, drain_port
     - 1,081 cycles at worst
   * - Round-robin shares within 2 %
     - Byte share of each queue over the backlogged window (``METRIC drr_share_error_qN``)
     - sched_strict_drr
     - 0.3 % at worst, on queue 64
   * - Zero lossless drops under 1,000 random reconfigurations at full load
     - Lossless frames dropped, from the scoreboard
     - recfg_random with ``+RECFG_OPS=1000``
     - none in 1,000 committed operations (149 more refused), no order fault, crossing at most 1,160 cycles

The test list runs recfg_random with 500 operations to keep the suite short. The 1,000-operation run was made once with the plusarg.

Cover points
------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Covergroup
     - Points
   * - ``frame_cg``
     - Size class (runt, 64, 65 to 127, 128, 129, up to 1,518, jumbo, 9,216, oversize) crossed with RU or DU port, fault kind crossed with port kind, VLAN tag crossed with eCPRI.
   * - ``egress_cg``
     - Egress priority crossed with port kind, lossless crossed with port kind, multicast copies.
   * - ``recfg_cg``
     - Every staging error and every commit error.
   * - ``drop_cg``
     - Every drop reason of the model.
   * - ``event_cg``
     - Pause in mid-frame, frame held by pause, XOFF set and cleared, headroom used, core reset under traffic, register reset in an access, access after each reset, frame after reset, remap under load, drain.

Unit tests
----------

The hardest units have testbenches of their own, each with an independent model written from the unit's contract. They are registered in ``tests.list`` files under ``dv/unit`` and run by ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Tests
     - What they check
   * - alloc_small, alloc_medium, alloc_full, alloc_two_banks
     - The allocator at 16 cells to full size: no pointer granted twice, free and allocated cells summing to the total every cycle, the last free cells in one bank, free cells only in a bank being read, a release in the cycle both writers take cells.
   * - cls_basic, cls_basic_seed2
     - Colliding keys filling a bucket and overflowing into the CAM, a full CAM, stage, abort and replay, lookups under both banks.
   * - qm_ul, qm_dl, qm_ul_full, qm_dl_full, qm_dl_mcast, qm_dl_mcast_slots, qm_dl_mcast_slots16, qm_dl_mcast_full
     - Random enqueue, dequeue, discard and flush at small and full size, with and without multicast copies: no cell on two lists, every cell returned, and the budget of every copy returned once on its own port with its own charge after the copy has been taken or flushed.
   * - qm_count_share, qm_count_share_full
     - The read counts at 64 cells and at full size under a release in every cycle while the walker sends a cell in every cycle: the walker never waits, both lanes meet on one cell in one cycle and in consecutive cycles, every cell is freed once, with its charge, within 8 cycles of its last read.
   * - recfg_holds
     - Remap holds: two commits fencing one queue, each hold ending at its own fence, HOLD_PENDING while a hold stands and for a flow or PCP entry of a port whose other kind of entry has a hold, a hold whose old queue is empty, holds with several old queues and counts that wrap, holds from a queue to a group and from a group to a queue, a move to a group that reaches the old queue and needs no hold, and removals whose PCP fallback is one group or two queues.
   * - adm_smoke, buf_conflicts, merge_backpressure, sched_drr, sched_drr_no_shaper, tx_ul, tx_dl, csr_regs, csr_counter_words
     - Admission budgets and charges, multicast copy budgets (reservation, headroom with the copy XOFF state and its hysteresis, lossy threshold, a lossless copy admitted while lossy copies are at their threshold, refusals and their interrupt pulses, copies returned by a bad frame, a port held at 1,024 copies, the reservation raised while lossy copies hold the descriptors, the copy state set by the XOFF threshold alone, and a port at the reset copy budgets fed by both DU ports, with no lossless copy refused while its port-priority's copy state is clear), bank conflicts and write holds, merge order under backpressure, deficit round robin and shapers, the read engine and egress unpacking, the register file and counter words.
     - Admission budgets and charges, bank conflicts and write holds, merge order under backpressure, deficit round robin and shapers, the read engine and egress unpacking, the register file and counter words.
   * - tx_dl_copies
     - Forty lossless frames of 64 to 1,600 bytes, each linked as a copy to all eight RU ports in one cycle while the ports are idle and the buffer takes every read at once: every copy's first beat leaves within 15 cycles of the offer (start, read and first beat, and one cycle for each other copy selected ahead), and the cells are returned after the last copy has read them.
   * - tx_ul_paused_priority, tx_dl_paused_priority
     - Frames of strict priority 6 selected on port 0 behind a stopped sink, then priority 6 paused for 4,000 cycles while priorities 5 and 0 of the port stay backlogged: the port carries them at 95 % of line rate or more, no frame of priority 6 starts, and priority 6 drains in its order once the pause lifts.
   * - ram_*
     - Each RAM wrapper size of the design built from the platform's macro models against the behavioural wrapper.

Formal proofs
-------------

``make formal`` proves the allocator and the queue manager at 16 cells and admission at full size with SymbiYosys, and CI runs it. The allocator proofs cover exclusive ownership of every pointer, the free count and grant progress, by induction with four banks and bounded to 10 cycles with two banks. The queue-manager proofs cover the release path and the memory port limits by induction, and exclusive ownership on the discard path, enqueue order, head validity and walker progress bounded to 8 to 18 cycles. A second queue-manager harness runs the downlink with multicast copies (eight RU outputs, 16 cells, two copy slots per port, four queues in use) and proves, bounded to 22 and 24 cycles from reset, that every free hits a cell released, discarded or fully counted on its lane, that the two frees of a cycle differ, that the walker counts only flushed copies, and that a multicast cell is freed once, only after its last read or walker count and within 7 cycles of it. The admission proofs, at full size with the partition carve abstracted and bounded to 6 and 8 cycles, cover lossless cells charged only to minimums, reservations and headroom, the headroom of each port-priority within its limit, and counters that return exactly the recorded charge of each released cell. Each harness also runs in the simulator under random legal stimulus with the same properties as concurrent assertions (formal_alloc, formal_alloc_two_banks, formal_adm, formal_qm, formal_qm_paced, formal_qm_mcast). The harnesses, their assumptions and the depth of each proof are described beside them in dv/formal.

Protocol models
---------------

``make model`` runs two Murphi models of the epoch commit and the remap holds with Rumur, outside CI. One interleaves the messages of the protocol freely, and the other steps the reconfiguration pipeline cycle by cycle. Both have one ingress port, two queues, two flows, two frames, two holds and an epoch counter modulo 4, select the design as built, refuse a commit with HOLD_PENDING also when a logged PCP entry belongs to a port one of whose flow entries has a hold, and check ownership, data, per-flow order and deadlock. Their contents, what they leave out and their run times are described beside them in dv/protocol.

The models found four reorders in the design as it was then built, each of which is now a top-level test and is fixed in the design and the specification.

.. list-table::
   :header-rows: 1
   :widths: 30 45 25

   * - Fault
     - Fix
     - Test
   * - A fence passed when an old frame was only selected, so the side list could start before it.
     - A frame counts toward a fence when it starts, is returned or is flushed.
     - recfg_fence_at_start
   * - Frames of a flow whose entry was removed missed the flow table and were not parked.
     - A flow hold also parks the frames of its flow that miss the table and are bound for its new queue.
     - remap_flow_removal
   * - A flow entry committed over a standing PCP hold of its port let its new frames pass the parked ones.
     - Such a commit is refused with HOLD_PENDING.
     - recfg_flow_over_pcp_hold
   * - After 32,768 further commits a standing hold no longer matched new frames of its flow.
     - A commit is refused with BUSY while a hold that old stands.
     - recfg_epoch_wrap

Coverage
--------

``make coverage`` builds the testbenches under Verilator with line and user coverage, runs the top-level tests on both builds and one test of each unit testbench, merges the data and reports line and branch coverage of ``rtl/`` and the cover-point bins. It fails below 90 % of lines or branches, when a cover point cannot be measured, or when any step cannot run. Its exclusions, each with a reason, and the tests it leaves out are listed beside it in dv/coverage.

Running
-------

``make test`` runs every registered test. ``python3 dv/run_tests.py --filter NAME`` runs the tests whose names match, and ``--sim verilator`` builds and runs them on Verilator instead of the simulator. A test can also be run alone with the simulator's own command on ``dv/tb/tb.f`` (or ``dv/tb/tb_lean.f``), top ``tb``, the plusarg ``+TEST=NAME`` and the random initial state on module ``lub_top``.

All 79 registered tests (top-level, unit, RAM wrapper and formal harness tests) were run by make test on the simulator and pass. The multicast tests (mcast_*) were registered later and run one at a time on the simulator, where mcast_remap_to_unicast, mcast_residence_8 and mcast_drain_loaded pass and the six others fail as listed under Known issues. On Verilator mcast_remap_to_unicast and mcast_residence_8 pass and mcast_drain_loaded fails as listed, so make coverage leaves the latter out. Run four at a time on eight cores they take about ten minutes together. recfg_epoch_wrap and recfg_random take 80 to 150 seconds each, and the others between 1 and 60 seconds. make coverage runs the top-level tests on both builds under Verilator, all but throughput, recfg_random, recfg_epoch_wrap and recfg_refusals, with one test of each unit testbench, and they pass there. Under Verilator the RTL reached 98.4 % of its lines and 98.1 % of its branches in make coverage.
All 79 tests registered before recfg_pcp_fallback_held, remap_unicast_group and remap_removal_group (top-level, unit, RAM wrapper and formal harness tests) were run by make test on the simulator and passed. Those three were run alone on the simulator and pass, with the reconfiguration tests and the unit tests of the holds and the queue manager, and each was also run alone on Verilator and passes, but neither make test nor make coverage has been run with them. Run four at a time on eight cores they take about ten minutes together. recfg_epoch_wrap and recfg_random take 80 to 150 seconds each, and the others between 1 and 60 seconds. make coverage runs the top-level tests on both builds under Verilator, all but throughput, recfg_random, recfg_epoch_wrap and recfg_refusals, with one test of each unit testbench, and they pass there. Under Verilator the RTL reached 98.4 % of its lines and 98.1 % of its branches in make coverage.

Known issues
------------

Every known failure, missed target, missing feature and weakness is listed here, one line each. A test named in the Test column is run and reported as known, and does not fail the run. Lines without a test name a weakness that no test shows yet.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Issue
     - Reason
   * - \-
     - A remap whose new destination reaches several queues (a multicast group, or a removed flow whose PCP fallback is multicast) gets no hold, so the flow's order across that commit is not kept.
   * - mcast_lossless_paused_member
     - Copy budgets and the copy state of XOFF are not built, so the copy registers answer PSLVERR, XOFF never rises for lossless copies held on a paused member port, and the partner is never stopped.
     - Not built yet.
   * - mcast_lossy_slow_member
     - Copy budgets are not built, so a paused or slow member takes every copy, and the cells of multicast frames count in QUEUE_DEPTH instead of MC_CELLS.
     - Not built yet.
   * - mcast_drain_loaded
     - On Verilator with the seed of the test list, the design's assertion FlushHeld in the flush unit of the downlink fails at about cycle 17,900, near the commit that drains RU port 5 under load. The same test passes on the simulator with that seed and another, and on Verilator with another seed.
     - Open. The assertion is inside the design, and the failure has not been traced from the ports.
   * - mcast_buffer_exhaust
     - MC_CELLS is not built and multicast cells count in QUEUE_DEPTH of the charged queue. DROP_FRAMES of the charged queue reads 0 where multicast frames were dropped by admission.
     - Not built yet. Whether a multicast frame dropped by cell admission names its charged queue in DROP_FRAMES is not stated in the specification, and the model expects it to.
   * - mcast_remap_to_group
     - A flow moved from a unicast queue to a group gets no hold, so a newer copy leaves a member port ahead of older frames of the flow in a paused queue of that port.
     - The queue manager appends a side list to one queue only.
   * - mcast_remap_overlap
     - A multicast flow moved to a group that shares members, with a change of class, gets no hold, so newer copies pass older ones on the shared members.
     - The queue manager appends a side list to one queue only.
   * - mcast_remap_removed_fallback
     - A flow whose entry is removed while its PCP fallback is a group gets no hold, so a newer copy passes older frames of the flow on the old port.
     - The queue manager appends a side list to one queue only.
     - Per-port multicast copy budgets (copy reservation, copy headroom and the lossy copy threshold) are not built. A multicast frame is charged once, to the queue of its lowest member port.
     - Not built yet.
   * - \-
     - The removal of a flow entry gets no hold when the PCP entries of the flow's port name more than one destination, so the flow's order across that commit is not kept.
     - A hold has one new destination, and the log row of a removal does not name the PCP of the flow's frames.
     - A remap whose new destination reaches several queues (a multicast group, or a removed flow entry whose port's PCP table reaches several queues or a multicast group) gets no hold, so the flow's order across that commit is not kept.
     - The queue manager appends a side list to one queue only.
   * - \-
     - A lossless multicast frame to eight RU ports can start its last copy up to 7 cycles late, beyond the 4-cycle margin of the residence budget.
     - The read engine accepts one selection per direction per cycle. mcast_residence_8 sees the 7-cycle spread and still passes with 17 cycles to spare.
   * - \-
     - A strict selected-frame FIFO full of frames of a paused priority keeps the port from starting lower-class frames until the pause lifts.
     - Selected frames are not reordered around a paused head.
   * - \-
     - When every free cell sits in one bank, the two directions together write 0.36 to 0.40 cells per cycle into it, and ingress is stalled.
     - Grants are steered by free-cell count so that this is rare, but it is not prevented.
   * - \-
     - A staging replay or abort under lookups that keep every bucket read port busy pauses uplink classification for one cycle per logged bucket.
     - The replay shares the lookup read ports.
   * - \-
     - The full-size design misses 400 MHz in synthesis before repair (make synth): worst setup slack -421.8 ps at the slow corner over 7,052 failing endpoints, worst from the hold release to the queue counts of the downlink queue manager, then admission accounting, the queue byte counters and the shaper sums. The layout estimate of the synthesis tool meets the clock by 94.9 ps. The full design is not laid out.
     - These paths are not yet pipelined. Two attempts were made, the second of which registered the pause inputs and the buffer bank ports.
     - Flushed multicast copies are counted only in cycles without a release, so under sustained full-rate reads a drain's cell return can be delayed.
     - The read-count memory has one read-modify-write port.
   * - \-
     - The full-size design misses 400 MHz in synthesis before repair (make synth): worst setup slack -215.3 ps at the slow corner over 2,329 failing endpoints, worst in the queue shaper sums, then from the released side list to the downlink queue counts, the DU ingress byte count to the frame fields and receive counters, and the allocator free counts. The layout estimate of the synthesis tool meets the clock by 45 ps. The full design is not laid out.
     - These paths are not yet pipelined far enough. Two more rounds of pipelining took the worst slack from -347.1 ps over 11,490 endpoints to this figure.
     - The full-size design misses 400 MHz in synthesis before repair (make synth): worst setup slack -234.9 ps at the slow corner over 5,015 failing endpoints, worst from the downlink queue counts to the downlink egress, then the DU receive keep decode, the shaper sums, the queue byte counters and admission accounting. The layout estimate of the synthesis tool meets the clock by 77 ps. The full design is not laid out.
     - These paths are not yet pipelined. Two attempts were made, the second of which registered the pause inputs and the buffer bank ports.
   * - \-
     - The layout of lub_cls (make pnr) does not route: the router still had 2,798 faults after 11 rounds, 2,289 of them metal spacing on M4, the pin layer of the register-file macros, with the macro pins on tracks. By global-route estimates it misses WC setup by 2.9 ps, WC hold by 56.8 ps on paths from input ports after 13,394 hold buffers, and BC hold by 134.4 ps on output ports.
     - Pin access and congestion around the register-file macros, which the macro placer sets back to back. One full attempt was made with the present settings; the run was stopped in routing for lack of time.
   * - \-
     - In make pnr the port delays of a unit count from a virtual clock with one latency for both corners (the fast tree's for early arrivals, the slow tree's for late ones), so output ports miss BC hold (lub_rx by 65.6 ps) and input ports are padded for WC hold beyond need.
     - The router gives a virtual clock one latency across corners, and the constraints cannot set one per corner.
   * - \-
     - Only lub_sched, lub_rx, lub_cls and lub_alloc have been laid out (make pnr), and lub_alloc does not route: 16,012 faults after six rounds, 13,478 of them metal spacing on M4 around its 128 register-file macros. lub_tx, lub_adm, lub_merge, lub_buf, lub_recfg, lub_csr and lub_qm have not been laid out.
     - The same pin access fault as in lub_cls. A layout takes tens of minutes per unit, and there was no time for the others.
   * - \-
     - make eqcheck fails on the downlink queue manager (lub_qm with eight outputs and multicast, 490,000 cells): no answer within the 1,800 s budget. The other 14 jobs prove equivalence.
     - The unit is three times the next largest, and the check ran on two threads of a loaded machine. It is not yet split into smaller jobs.
   * - \-
     - The time of make coverage on two cores is not shown. With two jobs on a loaded eight-core machine it took about 25 minutes.
     - The two builds of the top-level testbench under Verilator take about half of it.
   * - \-
     - No test sends an untagged frame without an eCPRI flow identifier (cover point tagged_ecpri_x), and no top-level test reaches some CSR branches (partial writes merged with the old value, the lean build's shaper and multicast registers, an access while the core is down, counter saturation) and a staging replay under full lookup load.
     - Tests not written yet.
   * - \-
     - Not covered by a top-level test: histogram bin saturation, which needs about 4.3 x 10^9 frames in one bin.
     - Saturation is out of reach of simulation.
   * - \-
     - The reference model has no copy budgets, and no top-level test covers a refused copy, copy headroom, the copy state with its XOFF, or the registers COPY_DROPS and PP_COPIES. At the reset copy budgets (512, 256 and 256) mcast_flood holds more copies on a port than the budgets admit and loses copies that the model expects, so it writes COPY_RESV 1,024, COPY_HEADROOM 0 and COPY_LOSSY 1,024 on every RU port, under which a copy is refused only when its port holds 1,024 copies. The other top-level tests run at the reset copy budgets. Only mcast_drain_depth and mcast_drain_applied read COPY_USED and MC_CELLS, and only mcast_drain_depth reads COPY_LOSSY_USED. The copy budgets are checked by the unit tests adm_smoke and qm_dl_mcast.
     - Top-level tests not written yet.
   * - \-
     - mcast_flood loads every RU egress port but never exhausts the buffer, so multicast admission drops are not reached at the top level.
     - The flood is limited by the DU ingress rate.
     - The residence bound of a lossless frame is not checked when its egress port sent more than 256 frames while it waited, and the run prints how many bounds were not known.
     - The scoreboard keeps the last 256 egress records of each port.
   * - \-
     - The model does not count the holds of multicast remaps toward REMAP_FULL. all_ports stages 16 unicast and 4 multicast remaps of DU port 9 in one commit, which reaches REMAP_FULL once a multicast remap makes a hold that counts.
     - How such holds count is not yet in the specification.
   * - \-
     - During traffic the model keeps the copies of a frame that admission may have dropped, until a drain settles them, so near a copy budget it can take a later copy as refused for certain too early.
     - The model does not learn an uncertain frame's outcome. The copy tests keep cell budgets far from full.
   * - \-
     - The reference model keeps remap epochs under 20-bit keys, so a PCP key can share its value with the key of a flow whose identifier is 0 to 7, which can make the model accept a frame as possibly held when it was not.
     - The model can only be too lenient here, never fail a correct design.
   * - \-
     - recfg_random accepts HOLD_PENDING for a flow entry of a port whose PCP hold the testbench has seen end, which would hide a hold that outlives its fences. In runs with the holds' states, fences and queue counts traced (seed 47 with 500 and 1,000 operations, seed 48 with 500), holds of up to 69,000 cycles were seen, each waiting while an unpaused round-robin queue of an oversubscribed RU port sent the frames of other flows counted by its fence, the testbench never estimated the end of a hold before the design released it, and the allowance was never used.
     - The allowance stays until the reference model predicts HOLD_PENDING from the specification.
   * - \-
     - The queue-manager proofs leave out remap holds and the side lists of parked copies, and the multicast harness leaves out aborts, returned frames and chain reads. With multicast copies, that the held-cell count equals the queued, in-flight and copy-held cells and that a valid head is a queued frame or copy of its own queue are checked only in simulation (formal_qm_mcast), not proved. The multicast proofs are bounded to 22 and 24 cycles from reset, of which the first 16 clear the read counts, and no cover run shows which cases that bound reaches.
     - Remap holds and side lists need a shadow of each hold and its parked frames, which is not built yet. The count and head properties were stopped undecided, the bounded runs at their fifth and seventh cycles after 2 to 3 minutes and the induction of the count after 6 minutes.
   * - \-
     - The admission proofs are bounded to 6 and 8 cycles at full size with the partition carve abstracted. Runs to 8 and 10 cycles were stopped undecided after 10 to 15 minutes.
     - The unit has no parameter to shrink its 80 queues and port-priorities, and each further cycle makes the solver much slower.
   * - \-
     - recfg_refusals stops making progress under Verilator after its third round of a staging command followed at once by a commit (no output for 300 s), while it passes on the simulator, so make coverage leaves it out.
     - Open. STAGING is reached only by timing, and the race may resolve differently under Verilator in a way the test does not handle.
   * - \-
     - The reference model computes free shared space from the partition targets, not the carved amounts, so while a shrink below occupancy is pending it can overestimate free cells by the shrink and expect a lossy frame that the design rightly drops.
     - The model does not follow the carve.
   * - \-
     - A lossy frame for which either outcome is accepted stays charged in the model if the design dropped it, and is not charged if the design kept it, so the model can be optimistic by up to one frame's cells afterwards.
     - The model does not learn an uncertain frame's outcome.
