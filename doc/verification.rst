Lubumbashi-TM verification plan
===============================

The top-level testbench drives every port of ``lub_top`` and checks what comes out against a transaction-level reference model written from the Lubumbashi-TM interface specification and its register map. It knows the block only through its ports and registers. The same testbench compiles for the full build and for the lean build (MCAST_EN, SHAPER_EN, HIST_EN and PREEMPT_EN at 0), and it runs on the simulator and on Verilator 5.052, which is used for line and branch coverage.

Testbench
---------

The top module ``tb`` instantiates ``lub_top`` with the four build parameters, a core clock of 2.5 ns and an asynchronous register clock of 7 ns, or of 10 ns when a test asks for it. Every run starts the design from a random state and runs with assertions on. The components are classes in ``lub_tb_pkg`` on virtual interfaces.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Component
     - Function
   * - ``lub_port_if``
     - One per port: ingress, express egress and preemptable egress AXI4-Stream, pause input and XOFF output, sized for the 512-bit ports.
   * - ``lub_ingress_driver``
     - One per port. Sends frames at line rate with 20 bytes of wire overhead per frame (7.8125 bytes per cycle on RU ports, 31.25 on DU ports), or faster for stress. Honours tready and, when asked, XOFF of the frame's priority at frame starts. Inserts idle beats inside frames.
   * - ``lub_mac_merge``
     - One per port, a model of the MAC merge sublayer described below. Drives the tready of both egress streams, always high on an idle express stream by default and random in backpressure runs.
   * - ``lub_stream_sink``
     - Two per port, one for each egress stream. Collects frames, checks tkeep and tuser beat by beat, and hands each frame with its stream to the scoreboard when its last beat is taken.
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

Each frame carries the ingress port and a unique frame number in its source MAC address, so that every egress frame is matched to its stimulus. After every core reset each ingress driver sends one short frame first, of 16 bytes on an RU port and 64 bytes on a DU port unless the test sets another size. The scoreboard takes the first frame that ends on a port after a core reset as the fragment that the port discards, and counts it as one frame in RX_FRAMES and RX_ERRORS with up to 9,216 of its bytes in RX_BYTES.

MAC merge sublayer
------------------

``lub_mac_merge`` stands for the MAC merge sublayer of IEEE 802.3br at each egress port. It carries one frame at a time on its wire. An express frame goes first, then a preemptable frame that was preempted, then a new preemptable frame. It takes a preemptable beat only while it sends that frame's fragment, and an express beat only while no fragment is being sent, so the express tready is held low while a fragment is finished. In the default mode it preempts the preemptable frame when an express beat is offered and the fragment sent has reached 64 x (1 + addFragSize) bytes, and never once it has taken the frame's last beat. It does not know the length of the rest of the frame, so the rule of IEEE 802.3br that the last fragment must also reach 64 bytes is not applied. Frames reach the scoreboard in the order of their last beats, which is their order of completion on the wire.

With ``line_rate`` set, the MAC takes beats only while the bytes waiting for the wire stay within two beats, and the wire moves 7.8125 bytes a cycle on an RU port and 31.25 on a DU port. Every frame costs its length plus 20 bytes, and each preemption adds 24 bytes (the 4-byte mCRC of the fragment, 8 bytes of preamble, SMD-C and fragment count before the continuation, and 12 bytes of gap). Without ``line_rate`` it takes beats as fast as the block offers them, which is how the tests of release 1.0 run.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Knob
     - Effect
   * - ``mode``
     - MAC_PREEMPT (the default), MAC_NO_PREEMPT (an express frame waits for the end of the preemptable frame), or MAC_EARLY_LAST (while an express frame waits, the rest of the preemptable frame is taken at once, so its last beat is taken early, and nothing is preempted).
   * - ``add_frag_size``
     - addFragSize, 0 to 3.
   * - ``line_rate``
     - Beats taken at line rate, as above.
   * - ``ready_percent``, ``preempt_ready_percent``
     - Random tready of both streams, or of the preemptable stream alone.
   * - ``resume_hold``
     - The wire is given to express frames alone, and a preempted frame is not resumed, as under express traffic that never pauses.

Immediate assertions in the class check its own rules: no express beat inside a fragment, no preemptable beat outside one, and no preemption of a frame that is not open. It counts per port the cycles in which an express beat is offered and not taken, which the scoreboard adds to the residence bound as MAC time.

While hold of its port is high, the MAC merge model ends the preemptable fragment at the first point where it may and takes no further preemptable beat, and express frames are not affected.

Time of day
-----------

``lub_tod_model`` drives ``tod_i`` from a model clock that advances 2 or 3 ns a cycle, 2.5 ns on average. A test can change its rate for a while or step it backward or forward, and every step is given to the reference model with the cycle in which ``tod_i`` shows it. The value is driven through a continuous assignment, so the clock draws nothing from the random streams of the registered seeds.

Reference model
---------------

``lub_model`` holds the registers, both table banks, the staging log and the epoch. It checks and parses frames (tkeep, tuser, runt, oversize, VLAN tag, PCP and flow identifier), classifies them under the tables of their epoch (flow table by buckets of four ways and the 16-entry CAM, PCP fallback, enables, direction, multicast members), and charges their cells to the budgets in the order of the interface specification: queue minimum, group reservation, pool shared space against alpha times the free shared cells, and port-priority headroom. It returns the charges when the last copy of a frame leaves or is flushed, and keeps the lossless occupancy and the XOFF state of every port-priority. It decides each multicast copy against the copy reservation, copy headroom and lossy copy threshold of its member port, with the copies outside copy headroom kept below the descriptors that the copy headroom leaves, holds the copy until it leaves or is flushed, and keeps PP_COPIES and the copy state of XOFF of every DU port-priority, set by a charge to copy headroom or by PP_COPIES at the XOFF threshold. It follows the carve of every partition item, and admits against the smaller of target and carved amount, with free shared space taken from the carved sizes, minimums and reservations. It keeps every remap hold of an accepted commit, whose fences count a frame once its last beat has been taken on either stream, a queue or a multicast group as its new destination, with its old queues and the frames its fences may count. The removal of a flow entry gives one hold for each distinct destination of its port's PCP entries as staged for the commit, which parks only the frames whose PCP names that destination. A log row of a flow entry staged and removed again before the commit is taken as such a removal, with the queues of the port's committed PCP table as its old queues. It predicts the error of every staging command (FULL, LOG_FULL, BUSY, ARG, ABSENT) and commit request (BUSY, UNNAMED_PORT, OVERCOMMIT with OVER and OVER_INDEX, REMAP_FULL, HOLD_PENDING), serves deficit round robin on recorded frames, and gives the residence-time bound of a lossless frame. It keeps PREEMPT of every port, and for every queue the streams it has been configured for since the last core reset, with each change in force from some cycle of its register write.

``lub_gate_model`` runs the gate schedule of every port from the interface specification on the same time of day: the administrative and operating lists with their swap, cycles with cut and extended entries, the change time of every CONFIG_CHANGE from a future or past base time, each refusal and its code, restarts after time steps with the gates frozen until them, and hold. Register writes of the tests go through the environment, so the model sees every gate register. It gives, for any time, the state of each gate, the close of its open run and the longest open run, from which the scoreboard judges each frame.

Checks
------

* Every egress frame is a frame that was sent, with the same bytes, on a port its classification allows, and not twice on one port. Every copy of a multicast frame comes from the classification of its first copy, and the frame must send as many copies as that classification gives.
* At the counter check every frame that has left is taken copy by copy. Each member queue of its epoch has sent its copy once or had it flushed, unless the copy may have been refused or a later frame of its ingress port has left that queue first, no other queue has sent a copy, and no copy is both sent and flushed. The copies that each port sends are counted apart from the model's record of them, and the two must agree.
* Frames of one ingress port leave each queue in their arrival order, and frames of one flow leave each port in their arrival order. A frame the model expects to be admitted and that another frame of its queue overtakes is reported as lost.
* The residence time in tuser equals the cycles from the acceptance of the last ingress beat to the first presentation of the first egress beat, on either stream.
* A queue is selected only while its stream is the configured one (PREEMPT, STRICT and PREEMPT_EN), so a frame leaves on a stream that its queue (either queue, for a frame of a commit window) was configured for at some cycle from 16 cycles before its arrival to its first beat. A frame never starts on one stream while a frame of its queue is open on the other.
* A lossless frame in a strict queue leaves within its bound: 40 cycles plus the port time of the lossless frames that were on the port or ahead of it, plus the port time of the longest lower-class frame on either stream after it arrived, plus the MAC time of the port's express stream from its arrival to its first beat. The check is skipped while the port is paused or under random backpressure.
* No frame of a priority starts while that priority was paused for the whole time in which the frame could have started.
* Egress tkeep is all ones except on the last beat, tuser is zero after the first beat, an egress beat is held until taken, and no ingress port is ready during a core reset (assertions in ``tb``).
* After the traffic has drained, every frame the model admits has left, and the counters RX_FRAMES, RX_BYTES, RX_ERRORS, RX_DROPS, TX_FRAMES, TX_BYTES (express frames), TXP_FRAMES, TXP_BYTES (preemptable frames, in the tests that use them), ENQ_FRAMES, DEQ_FRAMES, DROP_FRAMES and ENQ_BYTES match the model, and FREE_CELLS, CHARGED_CELLS, QUEUE_DEPTH and QUEUE_FRAMES show an empty buffer.
* Register read-back of configuration registers matches the model, and so does STAGE_STATUS.LOG_COUNT after every staging command.
* The residence-time histogram bins match the stamps of the frames sent, by class, in the tests that end with the common close (smoke, pause_mid_frame, shaper, stage_errors). They read zero in the lean build.
* No XOFF bit of a lossy class is ever set.
* No copy leaves a port that the model refuses it for certain, and COPY_DROPS lies between the copies refused for certain and those that may have been refused.
* With a gate list running, every express frame, and every preemptable frame that was not preempted, is on the wire (first beat presented to last beat taken, in time of day) inside an open window of its gate, or is an overrun that the model calls too long for any window. GATE_OVERRUNS lies between the overruns that are certain and those that are possible.
* No preemptable beat is taken in a set-and-hold window once HOLD_ADVANCE has passed since hold rose, and every rise and fall of hold lies within 4 cycles of the model's.
* A frame alone on its port whose gate is open with room for it starts within 64 cycles.
* The residence bound of a lossless frame adds the time its gate was closed, or open without room for a frame of the longest size, while it waited.

Where the order is free
-----------------------

The interface specification leaves some outcomes open, and the model then accepts any of them.

* A frame whose first beat falls between the write of COMMIT and the reading of its result may take either epoch. Its classification is taken from the epoch whose queue keeps the order. When both epochs place a copy on the port of its first copy, that choice can be wrong, so a later copy on a port that only the other epoch names moves the frame to the other epoch, and so does the counter check when the frame has sent every copy of the other epoch and not of its own. A copy that a drain flushes counts in ENQ_FRAMES and DEQ_FRAMES of its queue either way when the frame may have taken an epoch that makes no such copy or drops it at classification, when the copy may have been refused, or when the frame has sent no copy and admission may have dropped it. Such a frame with no copy sent also counts in RX_DROPS either way, and in DROP_FRAMES of its queue when it is unicast.
* Frames of different ingress ports that meet in one queue may leave in either order, so order is checked per ingress port and per flow only.
* A copy is decided in the model at the end of its frame and held until it has left the port, while the design decides it at the first cell and holds it until it is selected. A copy is therefore taken for certain only with a margin of 2 copies under its budgets, and refused for certain only with a margin of 4 copies over them after every copy that may have been refused is set aside. Otherwise either outcome is accepted, and such a copy is held in the model until it leaves, until a later frame of its ingress port leaves its queue before it, which shows it refused, or, after a drain, until it is settled as refused. The copy tests check exact counts that their own stimulus gives.
* A frame that has sent one copy was admitted, so a drain waits for its other copies that were not possibly refused, whatever the model expected of its admission. A drain also waits for a copy that may have been refused and for a frame that admission may have dropped and that has sent no copy, until every port they may leave has taken no beat for 1,024 cycles, because a port idles for a cycle or two between frames.
* The cells of a frame are charged when its last beat has been received and returned when its last copy has left the port, so the model holds cells longer than the design. A release reaches admission two cycles after the read and a drop may be decided against the occupancy of any of the last few cycles, so a frame is expected to be admitted only if it also fits with every frame whose last copy left from 16 cycles before its first beat on counted again, and with every earlier frame whose outcome is not yet known charged, also one that did not fit in the model.
* A frame is expected to be dropped by admission only if it does not fit even with every cell that the design may already have freed or never taken given back to every budget: the frame on the wire of each egress port and a whole frame for each port on which one may have started behind it, the frames whose outcome is not yet known, the last two cells of each frame that ended within 24 cycles, and 16 cells more. Either outcome is accepted for the frames between the two bounds, and their number is printed as ``METRIC uncertain_frames``. A frame that never leaves is counted as dropped by admission.
* The model learns the outcome of such a frame. It was kept when it leaves, and it was dropped when a later frame of its ingress port leaves the queue before it. The charges of a dropped frame are returned at once, and a kept frame that the model had not charged is charged until its last copy leaves.
* Partition changes are carved at times the specification leaves open. Until its pending register reads clear, the carved amount of an item lies anywhere between the amount it had and its target, and an item moved to another pool keeps its old amount there. A frame is expected to be admitted only at the least favourable end, with the limits at their low end and the carves counted against shared space at their high end, and is charged when it fits at the most favourable end.
* A lossless frame that begins in a commit window may take either epoch, so its residence bound is checked only when every queue it may have taken on its port is lossless, strict and not held.
* Admission decides cells in arrival order, so a lossy frame is expected to be admitted only if it still fits after every other frame still arriving when it ends has taken, in the same pool and queue, every cell it could have received by then (one beat a cycle, at most its length). A lossy frame that fits only without those cells may be dropped, and either outcome is accepted for it as above.
* A hold ends some time after the last frame its fences count has started. The specification bounds that time only by cycles in which no frame of the hold's direction reaches its enqueue, wait or discard, which traffic can keep from coming, and does not bound the time from a frame's start to its first beat out. A frame is taken as surely counted when it has one epoch, is expected to be admitted, sits in an old queue of the hold and ended 64 cycles or more before the COMMIT write that accepted the hold. A commit whose staged entries meet a hold (the same key, a PCP hold of the port of a staged flow entry, or a flow hold of the port of a staged PCP entry) is expected to be refused with HOLD_PENDING while a surely counted frame has not left and its priority has been paused since it arrived. It is expected to be accepted once every frame the fences may count has left 1,024 cycles or more before the COMMIT write. Between the two either outcome is accepted, counted as ``METRIC hold_uncertain``, and an acceptance obliges every surely counted frame to leave within 2,048 cycles of it. The same rule decides BUSY for a hold 32,768 or more epochs old.
* REMAP_FULL counts the holds that still stand. A commit is expected to be refused when the holds it needs and the holds that surely stand (by the rule above) exceed 16 in one direction, and either outcome is accepted while the holds that may stand would exceed it.
* After the wait on a commit that disables a port or queue, a hold with a disabled queue among its new queues must not still count a frame that has waited behind a pause of an enabled old queue since it arrived.
* A frame of a flow remapped in the same epoch may wait in a hold while other frames of its new queues pass it, so per-queue order and the residence bound are not checked for it. Per-flow order is checked on every egress port, for the copies of a multicast destination as for unicast frames.
* The share of each deficit round-robin queue is compared with its weight and with the model serving the same frames, not the cycle-level order of the queues.
* XOFF must rise within 64 cycles of the beat that completes the cell reaching the threshold, never before it. Its fall is checked only after the drain.
* RX_BYTES of a frame with a tkeep fault may stop at the fault.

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
   * - drr_long
     - Every RU port at line rate into round-robin queues 64 to 67 of DU port 8 (quanta 1,536, 2,560, 3,584 and 4,608), a priority 5 queue and two strict queues, with port 8 taking beats half the time. DU port 9 at half its line rate into round-robin queues 24 and 25 of RU port 3 (quanta 2,048 and 3,072), a priority 5 queue and two strict queues. Sizes 64 to 9,216 bytes. The non-strict priorities are released from a pause once every queue under test holds four frames, and priorities 5 and 7 are then paused at random. Windows of 200,000 cycles follow 20,000 cycles of warm-up (``+DRR_WINDOWS``, one in the test list, four in ``make drr-long``).
     - In every window, the share of each queue under test in the bytes that the round-robin queues under test of its port started in that window is within 2 % of its weight (quantum over the sum of quanta) and of the model's share over the same frames, relative to that weight. Each port carries at most 90 % of what is offered to it, no queue under test reads empty in a QUEUE_FRAMES sample every 4,096 cycles, and counters and an empty buffer are checked at the end (``METRIC drr_long_portP_windowW_worst`` and ``_model_worst``).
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
   * - mcast_flood, mcast_flood_mix2
     - Both DU ports at line rate into six groups that cover every RU port, with copy budgets that refuse a copy only at 1,024 copies. mcast_flood_mix2 runs it under frame mix 2, where RU port 0 still sends copies of frames whose admission the model leaves open after every frame it expects has left.
     - Every copy delivered once and in order, counters, an empty buffer afterwards.
   * - mcast_lossless_paused_member
     - A lossless group of RU ports 0 to 2 from DU port 8 under background load, with priority 6 of port 1 paused until its copy headroom fills, while the DU partner honours XOFF, then released.
     - XOFF of port 8 priority 6 set while port 1 holds its copies and cleared after the release, COPY_USED and PP_COPIES against the model, zero COPY_DROPS and no LOSSLESS_DROP, every lossless frame delivered on all three members.
   * - mcast_lossy_slow_member
     - A lossy group of RU ports 0 to 3 with a lossy copy budget of 16 on port 3, first with port 3 paused, then with the tready of port 3 high in 3 % of cycles.
     - The other members deliver every frame, port 3 delivers exactly the 16 first copies and then fewer copies than frames, COPY_LOSSY_USED, COPY_USED, COPY_DROPS, MC_CELLS and FREE_CELLS against the frames sent, no LOSSLESS_DROP, an empty buffer afterwards.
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
   * - hold_removal_staged_pcp
     - Under load, one commit removes an uplink flow's entry and moves the PCP entry that its frames fall back to, while the flow's older frames wait in a paused queue, with the flow in a lossless class.
     - No newer frame of the flow leaves while older ones wait, the flow's order holds on its egress port, and no lossless frame is dropped.
   * - hold_removal_split
     - Under load, an uplink flow's entry removed while the PCP entries of its port name three queues on two DU ports, and a downlink flow's entry removed while they name a queue and a group, each with the older frames in a paused queue and frames sent with every PCP. Then 14 flow moves stand behind a pause and a removal that needs three more holds is committed.
     - No newer frame or copy leaves while older ones wait, the older frames leave ahead of the newer ones of each PCP set, each destination gets the frames of its set in order, and the removal is refused with REMAP_FULL with EPOCH and the staging log unchanged, then accepted once the 14 holds have ended.
   * - hold_staged_removal
     - Under load, an uplink flow without an entry sent with every PCP while the PCP entries of its port name three queues on two DU ports and its older frames wait in a paused queue. Its entry is staged and removed again in one staging log and committed while its frames arrive, and then a PCP entry of its port is staged and committed while the holds stand.
     - The model gives one hold for each of the three destinations, no newer frame leaves while older ones wait, the newer frames leave each port after the older ones, per-flow order, and the PCP entry is refused with HOLD_PENDING with EPOCH unchanged.
   * - drain_with_standing_hold
     - Under load, a downlink flow moved from a paused queue of RU port 2 to a queue of RU port 1, and then another to a group of RU ports 1 and 3, and in each case port 1 drained while the hold stands.
     - APPLIED_EPOCH stays short of the drain for 2,000 cycles while the pause lasts. After the wait, the older frames have left, no newer frame leaves port 1, the group's copies reach port 3 in order, QUEUE_DEPTH, QUEUE_FRAMES and COPY_USED of port 1 read zero, and with the load stopped FREE_CELLS reads 16,384 and MC_CELLS zero.
   * - mcast_drain_return
     - 32 multicast frames whose copies on RU port 1 have been sent and whose copies wait on paused RU port 0, then port 0 drained while RU ports 1 to 7 send a backlog of short frames at line rate, and again with those ports idle.
     - MC_CELLS reads zero within 2 cycles per cell walked plus 100 cycles of the acceptance, plus one cycle for each frame started on another port in that time and one more per port, measured from the last read that still showed cells to the end of the COMMIT_STATUS read that showed the acceptance.
   * - remap_port_move, remap_idle_old_queue
     - An uplink and a downlink flow moved to another egress port behind a backlog, and a move whose old queue is already empty.
     - The old port's frames leave first, the new port starts within 64 cycles of the old port's last frame, and a hold with an idle old queue ends without more traffic.
   * - mcast_remap_to_group, mcast_remap_to_unicast, mcast_remap_overlap, mcast_remap_removed_fallback
     - A DU flow with a backlog behind paused priorities is remapped while both DU ports send at 90 % of line rate and every RU port at line rate: from a unicast queue to a group, from a group to a queue of one member, from a group to an overlapping group with a change of class and then without, and by the removal of its flow entry when the PCP fallback is a group.
     - No frame of the flow that began after the commit leaves a paused port while older ones wait, per-flow order on every member port from the scoreboard and from the wire, no lossless drop, counters and an empty buffer.
   * - mcast_residence_8
     - A lossless frame to a group of all eight RU ports, 22 frames of 11 sizes with every egress idle, then 40 frames among lossy traffic at line rate on every port.
     - Every copy checked against its residence bound, and the spread between the first and last copy of a frame (``METRIC mcast_residence_8_copy_spread``).
   * - mcast_residence_uplink
     - A lossless frame to a group of all eight RU ports, 22 frames of 11 sizes with the uplink idle, then 22 frames of the same sizes and 160 of the eight sizes up to 1,518 bytes, each sent after the copies of the one before have ended, while every RU port sends lossless frames of 64 to 300 bytes at 95 % of line rate to strict queues of the DU ports.
     - Every copy checked against its residence bound, and the residence of each copy against that of the same size and port with the uplink idle (``METRIC mcast_residence_uplink_delayed`` and ``METRIC mcast_residence_uplink_extra_worst``), with the uplink cells read per 1,000 cycles.
   * - mcast_drain_loaded
     - RU port 5 paused with copies of four groups and unicast frames queued, drained by a commit while the other RU ports send at line rate, frames to it while disabled, then enabled again.
     - Zero QUEUE_DEPTH of the port's queues after the wait, 16,384 FREE_CELLS once the load stops, and the cycles from the end of the commit call to the applied epoch (``METRIC mcast_drain_return_cycles``).
   * - mcast_buffer_exhaust
     - 9,216-byte frames from both DU ports into four groups of two RU ports, every member paused, until admission drops them.
     - Fewer than 1,024 free cells, MC_CELLS equal to CHARGED_CELLS and zero QUEUE_DEPTH of the charged queues while full, admission drops and their counters, every admitted copy delivered after the release.
   * - recfg_random
     - Random stage-and-commit operations of one to three flow or PCP entries, with random extra named ports, under line-rate load on all ten ports (``+RECFG_OPS``, 500 in the test list). A key whose own hold, or for a PCP entry a flow hold of its port, may stand is staged one time in four.
     - Crossing time, HOLD_PENDING against the model, no lossless drop, per-flow order and counters.
   * - pause_no_hol
     - Forty lossless priority 6 frames queued behind a pause, released until some are sent and paused again for 6,000 cycles while priorities 5 and 0 arrive at the egress line rate, on DU port 8 from four RU ports and on RU port 2 from DU port 8 at a quarter of its rate.
     - Bytes of priorities 5 and 0 sent within 400 cycles of their arrival, 99 % or more of those offered, before any selection and over the pause, then priority 6 complete and in order, no lossless drop.
   * - recfg_pcp_over_flow_hold
     - A flow's entry removed under load while its frames wait in a paused queue, then the PCP entry that is its fallback moved to another queue, and committed again after the pause has lifted and the hold has ended.
     - HOLD_PENDING from the model while the removal hold stands, the same commit accepted after it ends, and the flow's frames complete and in order on its egress port.
   * - cov_classify, lean_cov_classify
     - Random frames of the four header kinds (tagged or not, with the flow EtherType or not) from RU ports 0 and 3 and DU ports 8 and 9 to PCP and flow entries that name a drop, a queue of the other direction, a disabled queue, a multicast group without members and one with two members. They are sent under the reset parsing registers, then with FLOW_ETHERTYPE set to the EtherType of the plain frames and FLOW_OFFSET at 60 and 0, then with other DEFAULT_PRIO values, and last from a port disabled by a commit.
     - RX_DROPS of each port after the first part against a count from the test's own entries, and a drop for each reason of classification.
   * - cov_csr, lean_cov_csr
     - Four writes with random data and strobes to one register of every read-write kind, then writes with any strobes to a pool and a queue watermark and a histogram bin after traffic, and to COPY_DROPS. In the lean build MC_CELLS, HIST_BIN_WIDTH, every copy register and port shaper, and a sample of the groups, queue shapers, DU PP_COPIES and histogram bins are written where writable and read. Then accesses while the core is held in reset and while it initializes, and core resets at random register cycles of a write.
     - Read-back of the merged bytes against the model, zero after the clearing writes, zero without PSLVERR for removed features, PSLVERR in reset, STATUS.INIT_DONE set at the first access without PSLVERR, no effect of a refused write, the cut write completed, and the registers written reading their reset values afterwards.
   * - cov_abort_load, lean_cov_abort_load
     - Every RU port at line rate with 64-byte frames, and the DU ports at half their line rate with frames of any size. Thirty-two staging commands (new keys and keys of the traffic) are issued, and the entries are aborted 200 cycles after the load has started, and followed by a commit of nothing under the load. Then 16 new flow entries are staged and committed under the load, so that the completion replays the log, and a commit of nothing follows.
     - Ingress tready never low on a loaded port, classification of the later frames under the restored and the replayed bank, the residence bound of the lossless frames, the time of each abort (``METRIC abort_cycles_*``), no lossless drop, counters and an empty buffer.
   * - pre_remap_stall, pre_remap_stall_seed203
     - Flow 0x0100 of RU port 0 remapped from preemptable queue 65 to preemptable queue 66 of DU port 8 while express traffic of three RU ports preempts its last old frame (9,216 bytes), and queue 66 moved to express by a PREEMPT write right after the commit. The MAC of port 8 runs at line rate. Once 1,024 bytes of the old frame are taken, the MAC holds the preemptable tready low until an express frame preempts it, and then keeps the old frame preempted (``resume_hold``) until 2,000 cycles after the new frames have entered, so the new frames reach the port while the old frame is open.
     - The old frame is still open when the MAC releases it, the first new frame of the flow starts after the last old one has ended, crossing time.
   * - pre_early_last
     - Eight rounds on RU port 0 with its MAC in MAC_EARLY_LAST: a long preemptable frame F1 of queue 2, an express frame of queue 5 while F1 is open, then queue 2 moved to express (soon after, later, or after F1's last beat was taken) and its next frame F2.
     - F2 starts after F1 has ended, at least one last beat taken early.
   * - pre_strict_pause
     - Lossless frames of strict queue 71 among lossy frames of preemptable priorities 0 to 3 on DU port 8, from eight RU ports, with the mask of priority 7 set halfway. Then classes 1 and 2 made lossless in their round-robin queues, and priority 1 paused while priorities 1 and 2 arrive on the preemptable stream.
     - Residence bound with MAC time on enough lossless frames, no lossless drop, 90 % or more of the priority 2 frames sent during the pause.
   * - pre_no_preempt, pre_frag3
     - The lossless load of pre_strict_pause with the MAC of port 8 in MAC_NO_PREEMPT, or with addFragSize 3.
     - Residence bound with MAC time, no preemption and some express MAC time in the first, preemptions in the second.
   * - pre_commit_25g
     - A 9,216-byte preemptable frame to RU port 0 preempted by 9,216-byte express frames, a commit naming port 0 while both are open, then more frames on both streams and a drain of port 0 by a commit.
     - Crossing within 1,300 cycles for both commits, no frame cut, zero QUEUE_DEPTH of the port's queues and 16,384 FREE_CELLS after the drain.
   * - pre_recfg_random
     - recfg_random with 300 operations and ``+RECFG_PREEMPT=20``, which makes one operation in five a PREEMPT write of a random port (ACTIVE three times in four, a random mask), with a random addFragSize on every MAC.
     - As recfg_random, with TXP_FRAMES and TXP_BYTES.
   * - pre_throughput
     - throughput with PREEMPT at ACTIVE on every port, mask 0x0F on the DU ports and one of the two downlink priorities of each RU port, the MACs preempting without the line-rate limit.
     - As throughput (99.5 % of the offered bytes on each DU port, both streams together), preemptable frames on every port.
   * - pre_drr_shares
     - drr_long (one window) with every priority of DU port 8 preemptable, so that its four round-robin queues share the preemptable stream beside strict express queues, and priority 5 of RU port 3 preemptable beside its two round-robin queues on the express stream. Express goes first on the wire, so the round robins of one stream are measured on each port.
     - The shares of drr_long on each stream, preemptable frames on port 8.
   * - pre_reset_core, pre_reset_reg
     - Random traffic on every port with four preemptable priorities and line-rate MACs, and the core or the register domain reset alone once both streams of a port are in the middle of a frame. A PREEMPT write in the first register cycle after the core reset, or a PREEMPT read in the first cycle after the register reset.
     - PSLVERR for the early write, PREEMPT and the TXP counters at zero after the core reset, PREEMPT unchanged by the register reset, counters and an empty buffer.
   * - pre_drain
     - Large frames from every RU port to a preemptable and an express queue of DU port 8, and the port disabled by a commit once both of its streams are in the middle of a frame.
     - No frame cut, the MAC idle soon after the applied epoch, no frame started after it, an empty buffer, and traffic again once the port is enabled.
   * - pre_registers, lean_pre_registers
     - PREEMPT of every port written with its reserved bits set and with byte strobes, then traffic with four preemptable priorities on every port.
     - Reset values and read-back against the model, TXP counters, preemptable frames on both DU ports; in the lean build every PREEMPT and TXP register reads zero and every frame is express.

The tests of the time-aware gates run every MAC at line rate, so that the wire time of a frame is its length and overhead at the port's rate, and check the windows, hold, overruns and residence as above, with the common counter and empty-buffer checks at the end.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Stimulus
   * - gate_smoke
     - One port with a two-entry list under traffic.
   * - throughput_gates_open
     - throughput with every port's gates enabled and every gate open. The DU egress must still reach 99.5 % of the offered bytes.
   * - gate_windows_full_load
     - A control window of strict lossless priority 7 on every port under 85 % load, with the residence of every control frame checked and the time from each window's start to its first control beat reported.
   * - gate_review_g1 to gate_review_g5
     - The cases of the review rows G1 to G5 (see the design review).
   * - gate_change_future, gate_change_past, gate_change_refused
     - Changes at a future and at past base times, list registers refused while a change is pending, the lists swapped, and each refusal in its order with its event and interrupt.
   * - gate_step_back, gate_step_forward
     - Time steps under traffic with a list running, with a change pending and without a list, and forward moves below and above the step size.
   * - gate_cycle_overrun_underrun
     - A cycle time shorter than the list, which cuts entries, and one longer, which extends the last entry.
   * - gate_too_long, gate_rate_too_long
     - Gates whose longest open run is too short for the frames, and RATE lowered under waiting frames, then 0 and restored: every such frame leaves as a counted overrun, never dropped.
   * - gate_pause, gate_preempt_hold
     - Pause beside gates, and hold on both streams with ACTIVE set, HOLD_BYTES, and ACTIVE cleared under a running list.
   * - gate_remap, gate_drain, gate_enable_toggle
     - A flow moved between priorities whose gates differ, a port drained under a running list, and ENABLE cleared and set under traffic.
   * - gate_reset_core, gate_reset_reg
     - A core or register reset under a running schedule, and an access in the first cycle after it.

The review tests add directed cases: review_pcp_remap (a PCP entry remapped from a paused queue to another queue under traffic, and a flow on the PCP fallback given its first flow entry, with arrival order checked on the egress port), review_pause_after_select (a lossless frame taken from its queue behind a 9,216-byte frame on the wire, then its priority paused 40 cycles after its last beat with more than 7,000 bytes of the long frame still to go, or the port disabled by a commit instead), review_mcast_drain (multicast copies waiting on a paused port while another member port is drained), review_reset_cut_frame (a core reset in the middle of a 9,216-byte frame, the tail sent after the reset and counted in RX_ERRORS, then normal frames) and review_partition_change (lossy traffic filling pool 0 while one reservation grows and another shrinks below its occupancy, RESV_PENDING set and then clear, no lossless drop).

The repair tests check one rule each of the specification. The first four also run on the lean build, as lean_repair_apb_core_reset, lean_repair_apb_reg_reset, lean_repair_drop_frames and lean_repair_fragment_bytes.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Checks beyond the scoreboard
   * - repair_apb_core_reset
     - A register clock of 10 ns. Reads of ID and of STATUS, each cut by a core reset asserted between two core edges at one of the 48 core cycles after its setup phase, with a wait for INIT_DONE after each.
     - Every read completes with its value and OKAY (INIT_DONE set for STATUS) or with PSLVERR and zero read data, and both outcomes occur.
   * - repair_apb_reg_reset
     - Traffic on every port while writes of PP_THRESH, QUEUE_QUANTUM and, in the full build, QUEUE_SHAPER_RATE are each cut by a register-domain reset at one of the 48 core cycles after their setup phase.
     - The register written holds its old value or the value written, both outcomes occur, and every configuration and gate register that the model predicts reads its value, counters and an empty buffer.
   * - repair_drop_frames
     - On DU port 8, PCP 0 to disabled queue 0 and PCP 1 to uplink queue 70. Frames of RU port 3 and DU port 9 after a commit disables both. A bad frame of each of the six kinds to queue 2, then six 9,216-byte frames into queue 2 at alpha code 0 while its priority is paused.
     - RX_DROPS and DROP_FRAMES after each part, and at least one drop for lack of a budget.
   * - repair_fragment_bytes
     - After a core reset, fragments of 160 and 9,400 bytes on RU ports 0 and 1 and of 200 and 9,600 bytes on DU ports 8 and 9 presented while the ports initialize, and on RU port 2 the tail of a 320-byte frame cut by the reset, followed by the driver's short frame. Then traffic.
     - RX_FRAMES, RX_BYTES, RX_ERRORS and RX_DROPS of these ports before the traffic.
   * - repair_gate_disable_code
     - A change 50 ms ahead pending on RU port 3, and on DU port 9 after a second CONFIG_CHANGE refused with REFUSED_PENDING, then GATE_CTRL.ENABLE cleared on each.
     - CHANGE_STATUS ten cycles later, GATE_EVENTS.REFUSED and IRQ_STATUS.GATE_REFUSED clear after the cancel.
   * - repair_stage_dest_mask
     - STAGE_DEST written with its reserved bit 19, then every writable register of the register map written with all ones and with all zeros and restored. STAGE_CMD, COMMIT and CONFIG_CHANGE start an action and are not written. The classes are lossless while PP_THRESH is written, because its all-zeros value, an XOFF threshold of 0 that software must not write, raises XOFF at once.
     - The read-back equals the fields of the register map, and a register that a write clears reads zero.
   * - repair_hold_disable
     - RU port 5 with PREEMPT 0x1FF and a list of set 0xFF, set-and-hold 0x80 and set-and-release 0xFF entries (2,000, 30,000 and 2,000 ns), then GATE_CTRL.ENABLE cleared while hold is high.
     - Hold low within 4 cycles of the end of the write and low from then on.

Targets
-------

.. list-table::
   :header-rows: 1
   :widths: 22 38 20 20

   * - Target
     - Measurement
     - Test
     - Last result (``make test`` on revision 63bba68 unless named)
   * - 100G egress at 99.5 % or more of offered load
     - Bytes of frames first presented on the DU port in a 100,000-cycle window over bytes of frames for that port whose last beat was received in it (``METRIC throughput_du_min``)
     - throughput
     - 0.99702 (port 8), 0.99865 (port 9)
   * - Residence bound per lossless frame
     - The scoreboard bound, worst margin in cycles (``METRIC residence_worst_margin``)
     - residence
     - 19 cycles to spare
   * - Commit effective within 1,300 cycles
     - CROSS_TIME of each named port after the wait (``METRIC cross_time_portN``)
     - recfg_basic, drain_port
     - 930 cycles at worst (``make test``)
   * - Round-robin shares within 2 %
     - Byte share of each queue over the backlogged window (``METRIC drr_share_error_qN``), and over each window of 200,000 cycles (``METRIC drr_long_portP_windowW_worst``)
     - sched_strict_drr, drr_long (one window in the test list, four in ``make drr-long``)
     - 0.5 % at worst, on queue 64 (sched_strict_drr), and 1.22 % at worst over four windows, on queue 64 (``make drr-long``, revision 63bba68)
   * - Zero lossless drops under 1,000 random reconfigurations at full load
     - Lossless frames dropped, from the scoreboard
     - recfg_random with ``+RECFG_OPS=1000`` (``make recfg-long``)
     - none in 1,000 committed operations (102 more refused, each with HOLD_PENDING), no order fault, crossing at most 1,160 cycles (``make recfg-long``, revision 63bba68)
   * - The same with PREEMPT writes mixed in
     - As above, with one operation in five a PREEMPT write of a random port
     - recfg_random with ``+RECFG_OPS=1000 +RECFG_PREEMPT=20`` (``make recfg-long RECFG_PREEMPT=20``)
     - none in 1,000 committed operations, 289 of them PREEMPT writes (156 more refused, each with HOLD_PENDING), no order fault, crossing at most 1,158 cycles (``make recfg-long RECFG_PREEMPT=20``, revision 48f01e6)

The test list runs recfg_random with 500 operations to keep the suite short, and ``make recfg-long`` runs it with 1,000. ``make recfg-long RECFG_PREEMPT=20`` makes one operation in five a PREEMPT write, as pre_recfg_random does with 300.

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
   * - ``stream_cg``
     - Express and preemptable stream crossed with port kind, for every frame sent.
   * - ``fragment_cg``
     - For every preemptable frame, sent whole, preempted once or preempted more than once, crossed with port kind, and whether its last beat was taken early.
   * - ``recfg_cg``
     - Every staging error and every commit error.
   * - ``drop_cg``
     - Every drop reason of the model.
   * - ``gate_cg``
     - List operations, CONFIG_CHANGE outcomes by code crossed with port kind, future and past base times, steps backward and forward with and without a pending change, hold rising with each stream busy and overruns, and a cut last entry crossed with hold at the cycle end.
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
     - Random enqueue, dequeue, discard and flush at small and full size, with and without multicast copies, and random remap holds, some of which take only a set of PCPs, and drops for lack of a budget, at classification (disabled queue or port, queue of the other direction) and of bad frames, of which only the good unicast frames dropped for lack of a budget are counted in their queue: no cell on two lists, every cell returned, and the budget of every copy returned once on its own port with its own charge after the copy has been taken or flushed.
   * - qm_count_share, qm_count_share_full
     - The read counts at 64 cells and at full size under a release in every cycle while the walker sends a cell in every cycle: the walker never waits, both lanes meet on one cell in one cycle and in consecutive cycles, every cell is freed once, with its charge, within 8 cycles of its last read.
   * - recfg_holds
     - Remap holds: two commits fencing one queue, each hold ending at its own fence, HOLD_PENDING while a hold stands and for a flow or PCP entry of a port whose other kind of entry has a hold, a hold whose old queue is empty, holds with several old queues and counts that wrap, holds from a queue to a group and from a group to a queue, a move to a group that reaches the old queue and needs no hold, removals that give one hold for each distinct queue or group and class of the port's staged PCP entries with the set of PCPs that name it, a removal committed with a PCP entry of its port, a destination among the old queues that gives no hold, removal holds counted against REMAP_FULL, and the wait of the application on holds whose new queues include a disabled queue.
   * - recfg_open_wait
     - The application of a commit that disables a port waits until no frame is open on the port's egress, with the flush of its queues finished earlier or later than that, and open frames of enabled ports hold back no application.
   * - recfg_fence_end
     - A remap fence passes only once the frames it counts have ended on the wire, been returned or been flushed. Twelve frames of the old queue are selected and not ended at once, two leave in one cycle, a later commit flushes the two never selected, and the last frame is held on the wire for 300 cycles. The hold ends within 4 cycles of the last end.
   * - adm_smoke, buf_conflicts, merge_backpressure, sched_drr, sched_drr_no_shaper, tx_ul, tx_dl, csr_regs, csr_counter_words, csr_regs_no_preempt
     - Admission budgets and charges, multicast copy budgets (reservation, headroom with the copy XOFF state and its hysteresis, lossy threshold, a lossless copy admitted while lossy copies are at their threshold, refusals and their interrupt pulses, copies returned by a bad frame, a port held at 1,024 copies, the reservation raised while lossy copies hold the descriptors, the copy state set by the XOFF threshold alone, and a port at the reset copy budgets fed by both DU ports, with no lossless copy refused while its port-priority's copy state is clear), bank conflicts and write holds, merge order under backpressure, deficit round robin and shapers, the read engine and egress unpacking, the register file and counter words, the preemption registers with frames of both streams of every port counted in one cycle, and the same registers reading zero in a build without preemption, and the application of a commit that disables the new queue of a standing remap hold, which waits until the hold has ended, while a commit that disables another queue does not.
   * - csr_core_reset_sweep, csr_reg_reset_sweep
     - The register bridge with the register clock at four core periods, its edges off the core edges. A core reset swept over 48 core cycles across reads of ID and STATUS: each read returns its value with OKAY or zero with PSLVERR. A register-domain reset swept over 48 core cycles across a write of FLOW_ETHERTYPE: the register keeps its old value or takes the whole write, and a monitor at the register file sees only accesses that software issued, whole. The simulator clears every register of a domain at once, so a write with only part of its payload cleared cannot be produced.
   * - csr_write_masks, csr_write_masks_no_preempt
     - Every register of the register file written with all ones and then all zeros and read back against the field masks typed in from the register map, with and without preemption. The gate window is decoded by lub_gate and is not covered here.
   * - adm_drop_pulses
     - A one-cell lossless frame without budget dropped in each direction in every cycle for 70,000 cycles, then none: the lossless-drop output against a model of its pulse queue in every cycle, through the limit of the pending count and the drain of the pulses after the last drop.
   * - tx_dl_copies
     - Forty lossless frames of 64 to 1,600 bytes, each linked as a copy to all eight RU ports in one cycle while the ports are idle and the buffer takes every read at once: every copy's first beat leaves within 15 cycles of the offer (start, read and first beat, and one cycle for each other copy selected ahead), and the cells are returned after the last copy has read them.
   * - tx_ul_paused_priority, tx_dl_paused_priority
     - Frames of strict priority 6 selected on port 0 behind a stopped sink, then priority 6 paused for 4,000 cycles while priorities 5 and 0 of the port stay backlogged: the port carries them at 95 % of line rate or more, no frame of priority 6 starts, and priority 6 drains in its order once the pause lifts.
   * - ram_*
     - Each RAM wrapper size of the design built from the platform's macro models against the behavioural wrapper.
   * - gate_unit_regs, gate_unit_run, gate_unit_cut, gate_unit_change_future, gate_unit_change_past, gate_unit_change_refused, gate_unit_change_cancel, gate_unit_step_back, gate_unit_step_forward, gate_unit_hold, gate_unit_hold_disable, gate_unit_relief, gate_unit_rate, gate_unit_overruns, gate_unit_all_ports, gate_unit_all_ports_seed14, gate_unit_reset
     - lub_gate against a model of each port's schedule written from the interface specification, checked on all ten ports in every cycle: the registers and their access rules, lists with cut and extended entries, change times and refusals, steps, hold (the list of review row G4 among them), relief, RATE and ALLOWANCE writes, overrun counts and events, and a core reset under a running schedule. gate_unit_change_cancel clears ENABLE under a pending change (with and without a refused second request, before its change time is known and while its pass waits behind other ports), under a pending restart and with nothing pending, and checks CODE, PENDING and CHANGE_TIME. gate_unit_hold_disable clears ENABLE under a held window, under the rise ahead of one and after ACTIVE fell and rose, with assertions on. The view may lag the time of day by the pipeline the specification allows and be lower than the model by its margin, and is never higher.

Formal proofs
-------------

``make formal`` proves the allocator and the queue manager at 16 cells and admission at full size and at a small size with SymbiYosys, and CI runs it. The allocator proofs cover exclusive ownership of every pointer, the free count and grant progress, by induction with four banks and bounded to 10 cycles with two banks. The queue-manager proofs cover the release path and the memory port limits by induction, and exclusive ownership on the discard path, enqueue order, head validity and walker progress bounded to 8 to 18 cycles. With a flow hold, a PCP hold, or the two holds of a removed flow entry and the hold that adds the entry back, they prove by induction that a frame is parked exactly when it belongs to the held flow and ends while its hold stands and before that hold's append, that each side list counts its parked frames and that the held-cell count includes them, and bounded to 7 cycles that a side list is appended only after the flow's frames have left every old queue. A second queue-manager harness runs the downlink with multicast copies (eight RU outputs, 16 cells, two copy slots per port, four queues in use) and proves, bounded to 22 and 24 cycles from reset, that every free hits a cell released, discarded or fully counted on its lane, that the two frees of a cycle differ, that the walker counts only flushed copies, and that a multicast cell is freed once, only after its last read or walker count and within 7 cycles of it. Given those free properties it proves by induction that the held-cell count equals the queued, in-flight and copy-held cells, and it proves to 7 cycles that a valid head is a queued frame or copy of its own queue. The admission proofs, at full size with the partition carve abstracted and bounded to 6 and 8 cycles, cover lossless cells charged only to minimums, reservations and headroom, the headroom of each port-priority within its limit, and counters that return exactly the recorded charge of each released cell. At a small size (one RU and one DU port, two classes, two reservation groups, 16 cells) with the same abstraction, induction proves that the minimum, reservation, lossless, headroom and queue counts and the headroom total equal the charges the unit holds, that each budget stays within its limit, and that the lossless cells of every port-priority never exceed the minimums and reservations together plus its headroom limit. A harness of the uplink transmit unit with the scheduler of one port, four queues in use and PREEMPT, STRICT and the MAC's treadys free in every cycle proves, bounded to 12 cycles from reset, that no queue has frames selected or started and not ended on both streams, that a frame starts only as the oldest selected frame of its queue and on the stream it was selected for, and that a queue is selected only on its configured stream. Its cover run reaches a move of a queue to each stream while a frame is open on the stream it leaves. Each harness also runs in the simulator under random legal stimulus with the same properties as concurrent assertions (formal_alloc, formal_alloc_two_banks, formal_adm, formal_adm_small, formal_qm, formal_qm_paced, formal_qm_holds, formal_qm_holds_pcp, formal_qm_holds_removal, formal_qm_mcast, formal_preempt). A harness of the same transmit unit with the gate view of each port free in every cycle proves, bounded to 8 to 12 cycles, that with the check set no frame starts on a closed gate, that every start fits its room or the relief rule or is an overrun started on an idle stream with exactly one overrun pulse, that a lower-class frame on the express stream ends before a waiting strict queue's gate opens, and that with the check clear the view changes no output (formal_gate and formal_gate_clear run the same properties in the simulator). Hold is checked against a schedule of its own in formal_gate_hold, in simulation only. The harnesses, their assumptions and the depth of each proof are described beside them in dv/formal.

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

Mutants
-------

``make mutants`` applies each row of ``dv/mutants/mutants.tsv`` to its own copy of the tree and runs the row's test there. The rows are deliberate test bugs, never switches in the design. They were drawn by ``dv/mutants/draw.sh``, which picks lines of each unit with shuf, half of them in control logic, and gives each line the first fault of a fixed list of operators that fits it. Given ``--since`` and a revision, it draws only from the lines added or changed since that revision, so that a later draw covers new logic. A later draw only adds rows. ``dv/mutants/run.sh`` followed by row ids runs only those rows. A row is killed when its test fails, the testbench's cycle watchdog included. A build error or a run stopped at the runner's time limit is no kill. At most two rows may be waived, each with its reason in the table.

A row whose test passes is proved equivalent or counts as a failure. ``dv/mutants/equiv.py`` renames every module of the mutated copy and instantiates the module named for the row in ``dv/mutants/equiv.tsv`` twice on the same inputs. Yosys gives it the forward cone of the mutated register, through logic and registers. A register named ``*_q`` outside that cone has the same next state in both copies, so the mutated copy takes it from the original, and the logic that then has the same inputs in both copies is merged. Outputs outside the cone are equal for the same reason. The script asserts in every cycle that the outputs in the cone match, that the registers in the cone match, and a condition under which the mutated register may differ. SymbiYosys proves the assertions by k-induction from the state after a reset, and the reset stays a free input, so the proof covers every input sequence, later resets included. The condition is the argument for the row, written so that the solver checks it.

.. list-table::
   :header-rows: 1
   :widths: 8 40 52

   * - Row
     - Fault
     - Outcome
   * - m005
     - The lossless-drop pulse queue of lub_adm loses its saturation and wraps to zero past 65,535 pending drops.
     - Killed by adm_drop_pulses, which drops a lossless frame in each direction in every cycle for 70,000 cycles.
   * - m011
     - The hold-pending flag of lub_recfg_holds resets to one.
     - Waived. The flag may differ only while no commit check runs or in the check's first cycle, and every check clears it before its decision reads it. The induction proof of this argument at the ports of lub_recfg (``python3 dv/mutants/equiv.py m011``) is not run in CI, because the flag reaches the commit decision and with it most registers of the unit, which leaves the solver a large problem (see Known issues).
   * - m016
     - The last-cell flag of the read register of lub_tx_engine resets to one.
     - Proved equivalent at the ports of lub_tx_engine. The flag may differ only while the read register is empty, and every read loads it.
   * - m032
     - The valid flag of the hold check's match stage of lub_recfg_holds resets to one.
     - Proved equivalent at the ports of lub_recfg_holds. The flag may differ only while its key matches no hold, which is the case after a reset.

Every row drawn is still in the table. A row follows its text when a change moves or reformats it, and the scripts apply it to the one line that holds that text. m015 was drawn on the strict-priority pop of the transmit port, with its ``||`` turned into ``&&``. The per-queue selected-frame FIFOs removed that line, and the row was moved, with the same fault, to the pop line that replaced it (``|`` turned into ``&``). The two transmit streams of frame preemption then moved rows m012 to m017 to the lines that now do their jobs, each with its original fault. m012 still holds the strict requests of lub_sched (``eligible & strict_cfg`` turned into ``|``). m013 is on the selection valid, which now takes the strict selection or the go of either stream (``||`` turned into ``&&``). m014 is on the round-robin request of each stream (``!=`` turned into ``==``). m015 is on the loop that adds the start of each stream to the return pop of lub_tx_port (``pop | ...`` turned into ``pop & ...``). m016 and m017 are still on the read register of lub_tx_engine, whose requests are now the streams of each port. m016 resets the last-cell flag to one, and m017 takes the multicast flag from the next request. sched_drr kills m012 to m014 and tx_dl kills m015 and m017, and m016 is still proved equivalent. m030 survived all_ports and got a test of its own, merge_backpressure, which kills it. Before adm_drop_pulses and the proofs above, m005 and m011 were waived, and m016 and m032 were called equivalent by a miter bounded to 24 and 5 cycles from reset, which proved nothing past that depth. That bounded check has been removed.

Rows m035 to m046 were drawn with ``--since c82ef07`` over the lines that frame preemption added or changed: four in lub_sched, four in the transmit unit, two in lub_recfg_flush and two in lub_csr_hist. The rows on the tie-offs of the preemptable stream in lub_tx_port (m039 and m042) name tx_dl_no_preempt, because those lines are elaborated only in a build without preemption. All twelve are killed. sched_preempt_switch kills m035 to m038, three of them through its model of the selection and m035 through the assertion that a busy queue keeps its stream. tx_dl_preempt kills m040 and m041, tx_dl_no_preempt kills m039 and m042, recfg_open_wait kills m043 and m044, and csr_regs kills m045 and m046 on the histogram bins it reads against its model.

``make mutants`` ends with the counts of rows killed, proved equivalent, waived and not killed, and fails on any row not killed, proved or waived.

Gate-level simulation
---------------------

``make gls`` runs one top-level test of the default build on the netlist of ``make synth`` in place of the RTL of ``lub_top``, outside CI. The netlist is simulated with the platform's cell models and the macro models in ``rtl/macros``, with path delays and timing checks off. Unlike every other run, each register of the netlist and each word of the macro models starts unknown. With ``LUB_NETLIST`` defined, ``tb`` instantiates the netlist without parameters and checks the control outputs below on every core clock cycle in which neither reset is asserted and STATUS.INIT_DONE has been read since the last core reset. The first unknown value (X or Z) of each group fails the run. The number of groups that read unknown before the first reset edge is also printed, and the target fails when it is zero, because the run would then not have started from unknown state.

.. list-table::
   :header-rows: 1

   * - Group
     - Outputs of ``lub_top``
   * - RU and DU ingress tready
     - ``ru_s_tready_o``, ``du_s_tready_o``
   * - RU and DU egress tvalid
     - ``ru_m_tvalid_o``, ``du_m_tvalid_o``
   * - RU and DU egress tlast
     - ``ru_m_tlast_o``, ``du_m_tlast_o``
   * - RU and DU XOFF
     - ``ru_xoff_o``, ``du_xoff_o``
   * - RU and DU preemptable tvalid
     - ``ru_pm_tvalid_o``, ``du_pm_tvalid_o``
   * - RU and DU preemptable tlast
     - ``ru_pm_tlast_o``, ``du_pm_tlast_o``
   * - APB
     - ``pready_o``, ``pslverr_o``
   * - Interrupt
     - ``irq_o``

Each of the RU and DU rows counts as two groups and each APB output as one, 15 in all. The data outputs (tdata, tkeep, tuser, PRDATA) are not checked, as they may be unknown while their valid is low.

``make synth`` and ``make gls`` on revision 4a4aac4 (2,271,072 cells, of which 454,891 registers and 6,707 macros) gave these results. The RAM wrappers of that netlist tile fakeregfile_64x64, fakeregfile_32x46 and fakeram7_64x256.

.. list-table::
   :header-rows: 1

   * - Test
     - Result
     - Cycles
     - Unknown before reset
     - Checked cycles with an unknown control output
     - Wall time
     - Peak memory
   * - smoke_ul
     - passed
     - 14,005
     - 15 of 15 groups
     - 0 of 12,939
     - 1,065 s
     - 4.1 GB
   * - smoke_dl (``GLS_TEST=smoke_dl``)
     - passed
     - 12,759
     - 15 of 15 groups
     - 0 of 11,693
     - 675 s
     - 4.1 GB

The two ran one after the other, each on one simulator thread, beside make ci and equivalence checks on eight processors, under the target's limit of 8 GB of virtual memory. smoke_ul took the same 14,005 cycles as on the RTL.

Running
-------

``make test`` runs every registered test. ``python3 dv/run_tests.py --filter NAME`` runs the tests whose names match, and ``--sim verilator`` builds and runs them on Verilator instead of the simulator. A test can also be run alone with the simulator's own command on ``dv/tb/tb.f`` (or ``dv/tb/tb_lean.f``), top ``tb``, the plusarg ``+TEST=NAME`` and the random initial state on module ``lub_top``.

The plusarg ``+MIX=N`` gives a test another frame mix under its registered seed. The environment makes N unused objects per port while it is built, which draws on the random state of the test before any traffic, so every later random frame changes. MIX=0, the default, draws nothing. ``--mixes 1-40`` (or a list such as ``2,7``) runs each selected test once per mix under the name NAME_mixN, and a mix that is to stay in the regression is registered under that name with ``+MIX=N`` among its plusargs.

``make mixes`` runs the 24 tests that send multicast frames over frame mixes 1 to 40 (``MIXES``) on three slots (``MIX_JOBS``), outside CI. They are the 22 such tests of the default build and lean_all_ports and lean_cov_classify, whose frames of multicast entries the lean build drops at classification, so that there no copy may leave and RX_DROPS counts them. On revision 107d334 all 960 runs passed, in 2,289 s with 12,691 s of processor time. On revision 9dff7fa, whose read engine of the RU ports registers its chain read, ``make mixes MIX_JOBS=7`` was stopped for time after 477 runs, all passed: all 40 mixes of all_ports, drain_port, lean_all_ports, mcast_drain_depth, mcast_drain_loaded, mcast_flood, mcast_remap_overlap, mcast_remap_to_group, mcast_remap_to_unicast, mcast_residence_uplink and review_mcast_drain, and 37 of mcast_remap_removed_fallback. The other 12 tests were not run over mixes on that revision. Two earlier runs found faults of the testbench, none of the design. On revision 02da4af, before a drain waited for the copies that the model does not count on, mcast_flood (the only test run there) failed under 10 of the 40 mixes, each time with copies of RU port 0 sent after its counters were computed. On revision 63cb77e, 14 of the 960 runs failed: seven of hold_removal_split, which counted appended frames before their port could send them, six of mcast_remap_to_unicast and mcast_remap_overlap, whose frames of the commit window the scoreboard gave the wrong epoch, and one of mcast_drain_loaded, whose flushed frame had been dropped at classification under the new epoch.

A clean-clone run of ``.ci/run`` with an empty home folder on revision 4a4aac4, with the repairs of the register bridge, the drop and fragment counters, the gate registers and the transmit unit, ended with 321 passed and 0 failed in 37 minutes on eight processors, shared with a synthesis, equivalence checks and gate-level runs. It passed make lint and make elab on both builds, make test (209 tests passed and 10 known failures, 1,367 s), make formal (61 proofs, 2,028 s) and make coverage (98.8 % of the RTL's lines, 98.0 % of its branches and 243 of 261 cover points, 2,105 s) side by side, then make mutants (43 killed, 2 proved equivalent and 1 waived, 97 s). A clean-clone run of ``.ci/run`` with an empty home folder on revision 502c843, the first build of the time-aware gates, took 33 minutes on eight processors. It passed make lint and make elab on both builds, make test (192 tests passed and 10 known failures, 827 s), make formal (61 proofs, 1,023 s) and make mutants (43 killed, 2 proved equivalent and 1 waived, 78 s). make coverage reached 98.8 % of the RTL's lines, 98.0 % of its branches and 240 of 261 cover points (1,388 s), but failed, because gate_step_forward stopped on the watchdog under Verilator, and it ended with 303 passed and 1 failed. Verilator had read the test's forward step of 3 s, an unsized literal, as a step back of 1.29 s, after which the gates rightly keep their states until the base time. With the literal sized the test passes on the simulator and under Verilator (make test) and is no longer left out of make coverage. A clean-clone run of ``.ci/run`` with an empty home folder on revision 9dff7fa, with the registered chain read of the RU-port transmit unit, the copy-by-copy check and the frame mixes, ended with 263 passed and 0 failed in 24 minutes on eight processors: make lint and make elab on both builds, make test (157 tests, 943 s), make formal (55 proofs, 1,301 s) and make coverage (99.6 % of the RTL's lines, 98.5 % of its branches and 147 of 147 cover points, 1,346 s) side by side, then make mutants (43 killed, 2 proved equivalent and 1 waived, 80 s). The time on two processors was not measured. A clean-clone run of ``.ci/run`` with an empty home folder on revision 1b4d8e9, release 1.1, ended with 262 passed and 0 failed in 25 minutes on eight processors: make lint and make elab on both builds, make test (156 tests, 974 s), make formal (55 proofs, 976 s) and make coverage (99.6 % of the RTL's lines, 98.4 % of its branches and 147 of 147 cover points, 1,382 s) side by side, then make mutants (43 killed, 2 proved equivalent and 1 waived, 121 s). The time on two processors was not measured. A clean-clone run of ``.ci/run`` with an empty home folder on revision 98e54da, which adds adm_drop_pulses and the induction proofs of the mutants, ended with 212 passed and 0 failed in 30 minutes on eight processors: make test (120 tests, 1,091 s), make formal (53 proofs, 1,027 s) and make coverage (99.5 % of the RTL's lines, 98.5 % of its branches and 126 of 126 cover points, 1,487 s) side by side, then make mutants (31 killed, 2 proved equivalent and 1 waived, 105 s). A clean-clone run of ``.ci/run`` with an empty home folder on revision 2f7d55e, whose design, tests and proofs are those of the release, ended with 211 passed and 0 failed in 28 minutes on eight processors, six of them for its first 21 minutes while an equivalence job held the other two. It passed make lint and make elab on both builds, all 119 tests of make test on the simulator (850 s), all 53 proofs of make formal (1,377 s) and make coverage (99.4 % of the RTL's lines, 98.4 % of its branches and 126 of 126 cover points, 1,479 s), all run side by side, and then make mutants (34 rows killed, waived or proved equivalent, 228 s). An earlier clean-clone run of revision 63bba68, with the same design, tests and proofs, was held to two processors while layouts, synthesis and equivalence runs used the other six. It passed everything but mutant m032, whose equivalence check the kernel stopped at 14.2 GB (see Known issues), and took 80 minutes, with make coverage 4,581 s, make formal 2,405 s and make test 1,465 s side by side and make mutants 242 s after them. On the simulator recfg_random and recfg_epoch_wrap take about two minutes each, drr_long about one, and every other test under 35 s (make test, revision 63bba68). make coverage runs the top-level tests on both builds under Verilator, all but throughput, recfg_random, recfg_epoch_wrap, drr_long and the tests listed under Known issues, and the unit tests not in its skip list.

In the run of revision 2f7d55e the tests below gave frames of either admission outcome, drr_long because its ports are oversubscribed, (``METRIC uncertain_frames``) or commits of either hold outcome (``METRIC hold_uncertain``). Every other top-level test gave zero for both.

.. list-table::
   :header-rows: 1

   * - Test
     - uncertain_frames
     - hold_uncertain
     - hold_stood
     - HOLD_PENDING seen
   * - drr_long
     - 6,138
     - 0
     - 0
     - 0
   * - residence
     - 525
     - 0
     - 0
     - 0
   * - review_partition_change
     - 62
     - 0
     - 0
     - 0
   * - pending_watermark
     - 20
     - 0
     - 0
     - 0
   * - mcast_buffer_exhaust
     - 50
     - 0
     - 0
     - 0
   * - mcast_flood
     - 2
     - 0
     - 0
     - 0
   * - recfg_refusals
     - 0
     - 1
     - 0
     - 2
   * - recfg_epoch_wrap
     - 0
     - 1
     - 0
     - 0
   * - recfg_random
     - 0
     - 35
     - 32
     - 44

The tests hold_removal_staged_pcp, hold_removal_split, drain_with_standing_hold, mcast_drain_return, hold_staged_removal and mcast_residence_uplink passed in that run on the simulator and under Verilator in make coverage. mcast_residence_uplink took 235 s there, the longest of the coverage runs, against the limit of 600 s that its line in the test list sets.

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
     - A drain waits for a copy that admission may have refused, or a frame that it may have dropped, only until every port the copy may leave has taken no beat for 1,024 cycles. Such a copy held back longer, for example by a slow shaper or a long pause, can still leave after the counters are read and fail the counter check.
     - The 1,024 cycles are a choice of the testbench, not a bound of the specification, which gives none for the end of an undecided frame. No test has shown it.
   * - \-
     - The later work of the requirements after the time-aware gates is not built: eCPRI sequence-gap detection per flow, SECDED on the link RAM and the buffer, and cut-through for lossless frames toward faster ports.
     - It follows one feature at a time.
   * - gate_unit_change_refused
     - The room of an open gate reads 0 where the unit model allows none, port 6 gate 1 at cycle 22,664 (the model gives 21,496 to 21,712 bytes), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_unit_change_past
     - The room of an open gate reads 0 where the unit model allows none, port 4 gates 0 and 1 at cycle 1,085 (the model gives 21,525 to 26,356), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_unit_step_forward
     - The room of an open gate reads 0 where the unit model allows none, port 3 gates 0 and 1 at cycle 1,088 (the model gives 21,518 to 31,012), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_unit_step_back
     - The room of an open gate reads 0 where the unit model allows none, port 3 gates 0 and 1 at cycle 1,088 (the model gives 21,506 to 30,993), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_unit_rate
     - The room of an open gate reads 0 where the unit model allows none, port 0 gates 4 and 5 at cycle 18,765 (the model gives 9,414 to 9,452), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_unit_reset
     - The room of an open gate reads 0 where the unit model allows none, port 0 gates 0 and 1 at cycle 2,885 (the model gives 17,798 to 19,796), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_unit_all_ports
     - The room of an open gate reads 0 where the unit model allows none, port 0 gates 0 and 1 at cycle 2,948 (the model gives 21,971 to 30,887), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_unit_all_ports_seed14
     - The room of an open gate reads 0 where the unit model allows none, port 0 gates 2 and 4 at cycle 2,948 (the model gives 21,668 to 27,878), outside the conservative zeros that the specification allows.
     - Room and until open read 0 for two cycles when the change time of a change or restart becomes known, 55 to 85 cycles after the request or step, where the specification allows no zero. A room of 0 only holds frames back and never lets one overrun. Not yet fixed in lub_gate.
   * - gate_windows_full_load
     - With a control window of priority 7 on every port and every port at 85 % load, the design drops lossless frames that the reference model takes as surely admitted (frames 1603 and 2214 at seed 202), and the watchdog ends the run.
     - The reference model is at fault, not the design. The test gives class 7 a reservation of 1,024 cells with no headroom, and a 55-cell frame still arriving on another port had taken 45 of the last cells when the two frames ended, so the specification allows their drop. The model charges a lossless frame only at its last beat and did not count such cells. A correction of the model, which counts the cells of lossless frames still arriving as it already does for lossy ones, passed this test and the whole suite on its own branch and is not in this revision. With no headroom the test cannot check that no lossless frame is dropped.
   * - \-
     - The closure of the time-aware gates is not done. No mutant rows are drawn over the lines that the gates add, the bounded proof of hold on lub_gate is not made, and lub_gate has neither a layout job of make pnr nor a job of make equiv, so its netlist is laid out and proved in no job of its own. VERSION therefore still reads 0x0001_0001.
     - The feature was built and verified first. lub_gate has no reduced size for a proof or a layout, and most of its registers are the per-port entry records and the stages of the view, which have not been measured by a make target.
   * - formal_gate_hold
     - When the time of day advances by more than 8 ns a cycle, hold rises one cycle later than the sample cycle plus three cycles of pipeline after its instant (seed 72: 223 late rises of 280). At 2 to 3 ns a cycle it rises on time or up to 8 ns early.
     - The unit compares the time of day 8 ns ahead of the rise to cover its pipeline at the core clock, which is too little for larger advances. The bounded proof of hold on lub_gate is not made, because the unit has no reduced size.
   * - \-
     - The gate-level run (make gls) checks 15 groups of control outputs for unknown values, and the hold outputs of the gates (ru_hold_o and du_hold_o) are not among them.
     - The checked groups were set before the gates were added and have not been extended.
   * - \-
     - No test checks that the beats of a frame leave back to back while the MAC keeps within the line rate.
     - The testbench MAC at line rate takes a beat while no more than two beats of bytes wait for the wire, so it can run ahead of the line rate by more than the one beat of that rule, and without line rate it takes beats as fast as they are offered. Every test therefore accepts tvalid low between two beats of a frame.
   * - \-
     - When every free cell sits in one bank, the two directions together write 0.36 to 0.40 cells per cycle into it, and ingress is stalled.
     - Grants are steered by free-cell count so that this is rare, but it is not prevented. Cells are still written into that bank at that rate, so ingress slows and does not stop, and free cells return to the other banks as egress reads them. The allocator unit tests leave the last free cells in one bank, and no top-level test does.
   * - \-
     - A staging replay or abort under lookups that keep every bucket read port busy pauses uplink classification for one cycle per logged bucket.
     - The replay shares the lookup read ports. With every RU port at line rate with 64-byte frames, cov_abort_load sees no ingress stall and no missed residence bound.
   * - \-
     - The timing of record of the full design is the synthesis tool's layout estimate, which meets 2,500 ps by 43 ps with no failing end point (make synth, revision 4a4aac4), together with the routed timing of each unit alone in each of its parameter sets. Before repair the same netlist misses the clock by 4,771.8 ps at the slow corner over 28,385 end points. The worst of those paths is three cells long, from the ring head of an allocator bank through an inverter driving 36 loads and a full adder to the write address of the bank's 32 register-file macros. The full design is not laid out, so no routed timing of the paths between units exists.
     - The figure before repair times unsized cells with no buffers, which no layout leaves, and the smaller macros of the RAM wrappers split each array into two to four times as many tiles, whose address and data fan-out is buffered only in repair. Two rounds of pipelining before that change took the figure before repair from -347.1 ps to -215.3 ps. Every unit laid out alone meets setup and hold at both corners (make pnr, revision 63bba68).
   * - \-
     - The synthesis tool gives paths by the layout estimate only for the whole design, at most four of each kind, so most units in the table of worst paths have only a lower bound by the estimate (105.6 ps), not a figure of their own.
     - No command of the tool times a chosen unit or end point by the estimate.
   * - \-
     - The downlink queue manager is proved in nine parts, its five largest submodules and three RAM wrapper sizes alone and lub_qm with them as black boxes, so make equiv proves the netlist that joins the netlists of the parts and not a flat netlist of the whole unit from one synthesis. Optimisation across the borders of the boxes is not exercised at full size.
     - As one job of 625,907 cells the proof needed most of its budget of 1,800 s and once ended with no answer (revision 63bba68). In parts the longest took 166 s of check time (make equiv, revisions 3b2105f and 4a4aac4). A flat netlist of lub_qm with the downlink parameters is proved at the reduced size of its layout by make pnr-lub_qm-dl (CELLS=1024). The budget was not raised.
   * - \-
     - The hold repair on the extracted routes (make pnr) aims at 10 ps at every end point, so it pads many that already met hold, and the minimum input delay of 50 ps leaves every input path of a unit to be padded by the unit itself. Its removal of the wires of the touched nets does nothing under the router of the team, which has already taken those wires off, and has not been run under another OpenROAD build.
     - The stock flow repairs no hold after the detailed route, and one margin for every unit was kept simple. lub_qm-dl ends at 3.3 ps at BC, under the aim, after the touched nets are routed again (make pnr-lub_qm-dl, revision 3b2105f).
   * - \-
     - lub_buf and both queue managers are laid out only at a reduced size, lub_buf with 64 rows a bank (make pnr-lub_buf, ROWS=64, 111,321 cells and 64 macros), the uplink lub_qm with 1,024 buffer cells (make pnr-lub_qm, CELLS=1024, 37,919 cells and 128 macros) and the downlink one also with 1,024 buffer cells (make pnr-lub_qm-dl, CELLS=1024, 230,649 cells and 896 macros). At full size they have 215,569 cells with 1,024 macros, 70,308 cells with 2,048 macros and 625,907 cells.
     - The rows set only the macros and the row multiplexers of lub_buf, and its bank multiplexers and data registers for 1,024-bit cells stay at full size. No layout at full size was tried.
   * - \-
     - The single-port wrapper tiles fakeram7_64x256, so the 16 buffer banks take 1,024 macros of 1,556 um² (1,593,446 um² in all), where 256 fakeram7_256x256 took 715,008 um². The register-file wrapper tiles fakeregfile_64x64 in place of fakeregfile_128x64, at 83 % of its area for half the words. 131 of the 521 pins of fakeram7_64x256 still come to 0.060 um of its own M4 straps, where M4 keeps 0.072 um from wide metal. Arrays of 1,024 x 10 bits take 32 fakeregfile_32x46, so the area of the lub_alloc layout grew from 42,571 um² to 62,226 um².
     - The abstracts of fakeram7_256x256 and fakeregfile_128x64 put 131 and 52 M4 pins 0.024 um from their own M4 power straps, which no router cleared. fakeregfile_64x64 and fakeregfile_32x46 keep 0.072 um. The macros are placed so that vias land at the pins' outer ends, 0.073 um from the straps, and every unit was then routed with no faults (make pnr, revisions e3b53ec and 63bba68).
   * - \-
     - The equivalence reference of lub_rx, lub_adm, lub_csr, lub_recfg and lub_qm_copies has findings of unknown values (constants, indexes and a memory read), which the proof takes as free inputs. They have not been reviewed one by one.
     - Every job was proved with them (make equiv, revision 30b00a5), and no design change was traced to them.
   * - \-
     - The layouts have no layout-versus-schematic check. The proof of make pnr covers the netlist that the router writes from its database, not the connectivity of the GDS.
     - The macros have no GDS in the platform, and no such check was set up.
   * - \-
     - make ci misses the aim of half an hour on two cores. A clean-clone .ci/run of revision 63bba68 held to two processors, with other heavy jobs on the other six, took 80 minutes, of which make coverage took 76 minutes side by side with make formal (40 minutes) and make test (24 minutes), and make mutants 4 minutes after them. On eight processors a clean-clone run of revision 2f7d55e took 28 minutes, which meets the aim there.
     - About half of the processor time is make coverage, most of it in the constraint solver that Verilator starts for ``randomize()`` and in the builds of the top-level testbench, and another quarter is make formal. Nothing was dropped or shortened to reach these times.
   * - \-
     - Mutant m011 (the reset value of the hold-pending flag of lub_recfg_holds) is waived, the one waiver of the mutant table. The induction proof of its argument at the ports of lub_recfg (``python3 dv/mutants/equiv.py m011``) had no answer after 25 minutes of solver time on the induction step, where the proofs of m016 and m032 take about 2 seconds and 2 minutes in all.
     - The flag reaches the commit decision, so the cone that the proof must keep equal in both copies holds most registers of the unit, the fences of every hold among them. The argument is written in the table and in the condition of the proof.
   * - \-
     - Verilator 5.052 gives no count to the case arms of the old-value function ``local_old`` of lub_csr_regs, each of which leaves the function by ``return``, and counts its body once at time zero. These arms read zero and are excluded from make coverage.
     - A fault of the coverage simulator. A print in a copy of the unit showed cov_csr taking all six register arms with partial strobes in the same run whose counters stayed at zero, and a small module outside the design showed the same for case and if arms. The decode functions of the register package, whose arms also return, are counted. They are called inside always blocks, while local_old is called from a continuous assignment, and whether that is what sets it apart was not checked.
   * - \-
     - On an RU port, byte-deficit shares of three or four round-robin queues with frames of 64 to 9,216 bytes can miss 2 % of their weights in a window of 200,000 cycles even under an ideal scheduler, so drr_long checks two queues on RU port 3 and four on DU port 8.
     - A model of an ideal byte-deficit scheduler with the testbench's size mix, a script that is not part of the repository, missed 2 % in 0.5 % of the windows with two queues, 11.5 % with three and 61 % with four, because a 25G port sends only about 1.5 million bytes a window. The requirement gives no window length or byte count per queue for the RU ports.
   * - \-
     - drr_long keeps DU port 8 oversubscribed only through the monitor's random tready at 50 %, and shows the backlog of the queues under test by QUEUE_FRAMES samples every 4,096 cycles, not in every cycle. It compares bytes a window with the model, not the order of service.
     - The 512-bit egress takes beats faster than 100G, so eight RU ports at line rate cannot keep it backlogged. The queue of priority 5 that is not under test can move where a round starts, so the model's order is printed and not checked.
   * - \-
     - The last make coverage run (revision 4a4aac4) reached 98.8 % of lines, 98.0 % of branches and 243 of 261 cover points. The 18 bins not hit are all of the gates: in the gate unit testbench the refused CYCLE, INTERVAL and LENGTH codes, a change at a future base time and a step back (cg_change and cg_step, whose tests fail as known issues and are left out), and at the top level the DONE code, seven bins of the cross of codes with the port kind, two bins of a cut entry with hold, the last entry with hold, operation code 3 and a forward step while a change is pending (gate_cg). The unhit lines and branches of rtl/ were listed one by one on revision 122cc4e, at 99.6 % and 98.4 %, and not since. Unhit there were the false arms of the four shaper, four multicast and one preemption build conditions and one case default in lub_csr_cfg, counter saturation, the lookup hold-off in lub_cls, the refused read grant in lub_cls_stage, and ten points outside the registers and classification (a FIFO flush, three arms of the remap holds, one of them the downlink direction, one tkeep pattern of egress, out-of-range reads of three RAM models, a lossless copy return and a full ingress cell FIFO).
     - The false arm of each condition on MCAST_EN, SHAPER_EN or PREEMPT_EN cannot be taken in the default build, and the lean build, where it would be taken when lean_cov_csr writes those registers, gave no count for it. Whether Verilator removes the constant condition there before it places its counters was not checked. Saturation needs 2^32 events. The hold-off and the refused grant were not reached by a staging replay and abort with every RU port sending 64-byte frames at line rate (cov_abort_load).
   * - \-
     - Verilator 5.052 keeps one register for the ``$past`` of matching arguments in the copies of a generate loop, so an assertion on ``$past`` or ``$stable`` of a signal declared inside the loop checks the wrong copy under Verilator. FlushHeld of the flush unit was affected and is written on the indexed ports.
     - A fault of the coverage simulator. The generated code was searched once and no other assertion was affected, but no check finds new cases.
   * - \-
     - Not covered by a top-level test: histogram bin saturation, which needs about 4.3 x 10^9 frames in one bin.
     - Saturation is out of reach of simulation.
   * - \-
     - The residence bound of a lossless frame is not checked when its egress port sent more than 256 frames while it waited, and the run prints how many bounds were not known.
     - The scoreboard keeps the last 256 egress records of each port.
   * - \-
     - During traffic the model keeps the copies of a frame that admission may have dropped until it learns the frame's outcome or a drain settles them, so near a copy budget it can take a later copy as refused for certain too early.
     - The outcome of a frame is learned only when it or a later frame of its port leaves its queue. The copy tests keep cell budgets far from full.
   * - \-
     - The reference model expects an admission drop only when a frame does not fit even without every frame whose outcome it does not yet know, so while such frames wait behind a pause most drops at a full pool stay in the either-outcome band (62 frames in review_partition_change, two of which were kept).
     - The outcome of a frame is learned only when it or a later frame of its port leaves its queue.
   * - \-
     - The reference model accepts HOLD_PENDING until 1,024 cycles after the last frame a hold's fences may count has left, and an acceptance while every surely counted frame leaves within 2,048 cycles of it, because the specification bounds the end of a hold after its last fenced frame starts only by cycles free of enqueues in its direction, and does not bound a frame's start before its first beat out.
     - Conservative window for a bound the specification does not give.
   * - \-
     - The reference model keeps remap epochs under 20-bit keys, so a PCP key can share its value with the key of a flow whose identifier is 0 to 7, which can make the model accept a frame as possibly held when it was not.
     - The model can only be too lenient here, never fail a correct design.
   * - \-
     - The queue-manager proofs of remap holds cover a flow hold, a PCP hold, and the two holds of a removed flow entry (two destinations of the port's PCP entries) with the hold that adds the entry back, all with unicast frames and one commit at a time. Holds to a group, parked copies with their side lists and holds of two commits at once are not proved, and since each destination of the removal has its own PCP set, the proofs do not tell the PCP-set compare of a hold from its destination compare. The order of parked frames among themselves and the heads property with a hold are checked only in simulation (formal_qm_holds, formal_qm_holds_pcp, formal_qm_holds_removal). With multicast copies the heads property is proved only to 7 cycles from reset, before the read counts are cleared, and the multicast harness leaves out aborts, returned frames, chain reads and remap holds. The inductions of the held-cell counts take the free properties as assumptions, and the walker's frees are proved only to 6 to 22 cycles.
     - Each further cycle of these bounded runs takes several times the solver time of the one before. An appended frame first reaches a head in cycle 7 after a removal and in cycle 8 otherwise, the order proof after a removal took 367 s to 8 cycles, and the multicast heads proof needs 80 s of solver time for its 7 cycles and about 150 s more for an eighth. Remap holds have not been added to the multicast harness.
   * - \-
     - The admission proofs are bounded to 6 and 8 cycles at full size, and proved by induction only at a small size with one port per direction and one held cell per direction, both with the partition carve abstracted, so partition changes are not proved. The shared and pool counts are not proved.
     - Runs to 8 and 10 cycles at full size were stopped undecided after 10 to 15 minutes, and the counts by induction were stopped undecided after 2 to 5 minutes when proved together or with two held cells per direction. The carve walk is not yet in the harness.
   * - \-
     - The fences of a hold count the frames of every flow in its old queues, so a lossless flow can stay parked for tens of thousands of cycles behind lossy frames of other flows, beyond its residence bound.
     - The residence bound is stated without a remap hold on the frame's flow. Fences per flow are not built.
   * - \-
     - Copy headroom is shared by the lossless classes of an RU port, so a lossless copy can be refused while the XOFF of its own port-priority is clear, when other port-priorities have filled the headroom and its own PP_COPIES is below its threshold. A COPY_HEADROOM raised while fewer descriptors than the increase are free can also refuse a lossless copy without XOFF, as the specification states.
     - The copy budgets are per RU port, and XOFF is per ingress port-priority.
   * - \-
     - The ports do not show in which bank a cell lands, so no test aims uplink reads at the bank of a frame's copies. In mcast_residence_uplink (make test) the DU ports read 0.59 lossless uplink cells per cycle. 221 of the 1,456 copies (in 46 of the 182 frames) left one cycle later than with the uplink idle, and none later than that. The three cycles that the downlink residence budget allows for retried copy reads are therefore not shown in full.
     - Bank collisions are left to chance. Every copy stayed within its bound, with 16 cycles to spare at worst.
   * - \-
     - The gate-level run (make gls) covers one top-level test at a time, smoke_ul and smoke_dl so far, of the default build on the netlist before layout, with zero delays and no timing checks, and is outside CI. The lean build has no netlist run.
     - No layout of the full design exists, so there is neither a routed netlist nor delays to simulate. A run of the full netlist took 7 to 8 minutes and 4.3 GB on a shared machine (make gls, revision 63bba68).
   * - \-
     - A flow entry staged and removed again before the commit gives the holds of a removal, so its frames are parked until its old queues drain and its holds count toward REMAP_FULL and HOLD_PENDING, although its destination does not change.
     - The staging log keeps no record that the flow ends where it began, so the specification treats the row as the removal of a flow that had no entry (hold_staged_removal).
