Lubumbashi-TM architecture
==========================

Lubumbashi-TM has two independent datapaths that share one cell buffer. The uplink carries frames from the eight RU ports to the two DU ports, and the downlink carries frames from the DU ports to the RU ports. Each direction writes one 1,024-bit cell and reads one cell per cycle. Everything except the APB slave runs on the core clock.

.. code-block:: text

             uplink (RU 0..7 -> DU 8,9)              downlink (DU 8,9 -> RU 0..7)
   lub_rx x8 -> lub_merge -> lub_cls -> lub_adm    lub_rx x2 -> lub_merge -> lub_cls -> lub_adm
                                     \                                      /
                          lub_alloc + lub_buf (16 single-port banks, shared)
                                     /                                      \
   lub_qm (uplink) -> lub_sched x2 -> lub_tx       lub_qm (downlink, multicast) -> lub_sched x8 -> lub_tx

   lub_recfg (epochs, holds, flushes, partition)   lub_csr (APB4, registers, counters, histogram, interrupts)
   lub_gate (gate control lists, change times, hold, gate views for both lub_tx)

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 15 10 75

   * - Unit
     - Instances
     - Function
   * - lub_rx
     - 10
     - Frame checks, extraction of PCP and flow identifier, epoch latch at the first beat, packing of beats into cells.
   * - lub_merge
     - 2
     - Per-port cell FIFOs and a round robin that passes one cell per cycle per direction.
   * - lub_cls
     - 1
     - Flow table, CAM and PCP tables in two banks, one lookup pipeline per direction, and the staging engine.
   * - lub_adm
     - 1
     - Admission of every cell against the buffer budgets and of every multicast copy against the copy budgets of its port, charge and release accounting, XOFF, partition carving. Its last stage takes a pointer, writes the buffer and reports the cell to the queue manager.
   * - lub_alloc
     - 1
     - Free lists per bank with prefetch caches, two grants per cycle.
   * - lub_buf
     - 1
     - Sixteen single-port banks of 1,024 cells, with the read-read conflict rule and a write holding register per direction.
   * - lub_qm
     - 2
     - Frame assembly into chains, queues as lists of frames, head descriptors, discard list and walker, cell release, multicast copies and remap side lists.
   * - lub_sched
     - 10
     - Strict priority, deficit round robin and shapers per egress port.
   * - lub_tx
     - 2
     - Selected-frame FIFOs per queue, the gate check at the start, the read engine of the direction, egress FIFOs and unpacking per port.
   * - lub_recfg
     - 1
     - Epoch commit, crossing detection, replay trigger, holds, flushes and the partition load.
   * - lub_csr
     - 1
     - APB4 slave and clock-domain bridge, register file, counters, histogram and interrupts.
   * - lub_gate
     - 1
     - Gate control lists of the ten egress ports, change times and restarts, the pass, hold, the gate registers and the view of each port's gates.

Unit interfaces
---------------

Every unit boundary is a valid and ready handshake, or an event that the receiver always takes. The types are packed structs of ``lub_pkg``.

* lub_rx to lub_merge carries ``lub_cell_t`` cells. The header of every cell holds the ingress port, first and last flags, the byte count (1 to 128), the epoch latched at the frame's first beat and the classification fields. The last cell also holds the frame status, the frame length and the timestamp of the last beat. A bad frame ends with a last cell whose status is not OK, and that cell is never written to the buffer.
* lub_cls passes every cell with ``lub_cls_res_t``, the classification of its frame, looked up at the first cell and held per ingress port for the rest.
* lub_adm takes a pointer from lub_alloc, writes the cell to lub_buf and reports it to lub_qm as ``lub_cell_ev_t`` in one cycle. A frame that is dropped or bad produces one abort event at its last cell, and a kept frame produces its last cell with the abort flag clear, so every frame has exactly one outcome.
* lub_qm offers the head frame of every queue (``lub_frame_t``) to the schedulers and the read engine, pops one frame per cycle per direction, answers chain-memory reads one cycle after the request, and frees every cell that the read engine reports as read.
* lub_sched presents a selection for a queue whose head is valid in the same cycle. The read engine accepts at most one selection per cycle per direction and pops that queue's head in the same cycle.
* lub_csr passes each access to the gate window to lub_gate as ``lub_gate_req_t``, one at a time, and lub_gate answers it with one response in a later cycle.
* lub_gate gives each egress port a registered ``lub_gate_view_t`` and its hold output, and each transmit port reports back each frame it starts too long for any window.
* The allocator's free count and the queue managers' held counts are registered with the same timing, so the free cells and the cells held by the two directions add up to 16,384 in every cycle, which the top level asserts.

Unit notes
----------

* The allocator keeps the free rows of each bank as a ring in the bank's free-link memory, with a head, a count and an unused watermark, instead of a list threaded through next links. A ring has no read-to-address loop, so a single free list per bank refills its prefetch cache at one pointer per cycle. Each bank has a store of sixteen entries, eight of which are the prefetch cache and eight hold freed pointers waiting for the link memory.
* Writes are steered to the idle bank with the most free cells. A write whose bank cannot be written in its cycle waits one cycle in the direction's holding register. When the free cells are concentrated in one bank, the write path stalls for at most five cycles in a row, and the merge FIFOs absorb it.
* The queue manager keeps two frame registers per queue, the head and one look-ahead frame, refilled from the descriptor and frame-link memories one read per cycle per direction. One queue can be popped in two consecutive cycles and then every other cycle.
* The scheduler takes each queue's frame count as well as its head, because the head register is briefly invalid after a pop while the look-ahead refills. Strict priority and deficit refills are decided on backlogged queues, so such a gap neither lets a lower strict queue ahead nor refills deficits early.
* Each egress port keeps its selected frames in a FIFO of two frames per queue rather than one per class, so a selected frame of a paused priority holds back only its own queue. A queue whose FIFO is full is shown to its scheduler as if its head were not ready, so that the selection needs no check of room after the scheduler's choice. The start takes the highest-priority strict head that may start, and otherwise the next other head in round-robin order. The look-ahead adds the beats of the frames started and not yet sent to those of the selected frames of unpaused priorities, each term capped at the threshold, so the sum is 7 bits wide. The comparison is registered to keep the sum out of the selection path, so the look-ahead stays closed in the cycle after a selection and in the cycle a pause is cleared, which makes it open a cycle late at worst and never early. Each transmit unit registers the pause states of its ports on entry, as lub_top does for the schedulers, so that both see a change in the same cycle and no logic outside the unit reaches the start pick.
* With preemption every egress port has an express and a preemptable stream. Each stream has its own cursor, egress FIFO, look-ahead sum and start arbiter, and the express stream alone starts strict frames. The FIFOs of selected frames stay per queue and are shared by the two streams, with each entry tagged with its stream. The read engine grants the lossless express streams first, then the other express streams, then the preemptable streams, each group in round robin. Preemptable streams filling their FIFOs would otherwise take enough reads in a plain round robin to leave an uplink express frame without a beat at line rate. The two streams of a port sit side by side in the round robin, so that with the preemptable streams idle it grants in the same order as a build without them.
* Read data comes back tagged with its port only. The read engine keeps the stream of every accepted read in a FIFO of four entries, which is enough because the reads of a direction return in order and at most three are in flight.
* Each scheduler keeps the current stream of each queue in a register, and a queue whose current stream differs from its configured one is not eligible. The read engine reports a queue busy on a stream while it has a frame selected there, or started there and not ended, counted by an up-down counter per queue and stream. These busy bits are registered before they cross to the schedulers and rise two cycles after a selection, so a scheduler also keeps the stream of a queue it selected in the cycle before. Each stream has its own round-robin pointer and refill. A strict queue waiting for its head holds the whole port for that cycle, as in a build without preemption.
* Multicast copies carry the number of unicast frames enqueued to their queue before them, instead of a per-direction sequence number on every element, which gives the same arrival order without a sequence memory for unicast frames and cannot wrap while a paused queue holds its head.
* Admission decides the copies of a multicast frame at its first cell, all members in the cycle of the cell's budget check, against copy counts held in registers per RU port (reservation, headroom, lossy and total) and per DU port-priority (lossless copies and those in headroom). A copy is refused while its port holds 1,024 copies, so a copy linked at the end of its frame always finds a free descriptor. The room of the reservation and of the lossy copies also compares the copies outside copy headroom, counted in a register of their own, with 1,024 less COPY_HEADROOM held in a register, so the decision waits on one comparator per budget as before. The copy state of a DU port-priority compares its lossless copies with both thresholds of PP_THRESH. The check of a free descriptor at the end of a frame stays as a backstop for smaller copy memories.
* Each copy's budget (headroom bit, lossless bit, ingress port and class) is written beside its descriptor in a memory of the copy unit, and read back and returned to admission when the descriptor is freed, after a pop or after the walker fetched the flushed copy. A port frees at most one descriptor per cycle, so each port has one return path.
* The read counts are 16 arrays of 1,024 x 4 bits, one per buffer bank. Each is at the 4,096-bit line and kept in registers, so a second read and write port costs a read multiplexer and write enables, not a two-port macro. The read engine's releases and the walker's cells each have a lane with its own port. A cell reached by both lanes in one cycle is counted twice by the release lane, which alone writes and frees it. Each lane frees on its own free port of the direction, so with multicast the walker's frees of discarded frames pass through the walk lane too.
* The charge identity of a cell carries a multicast flag, so the cells of a multicast frame count in MC_CELLS and leave the queue depths alone while they are still charged to the budgets of the lowest member's queue.
* Admission decides each cell on counts that do not yet hold the charges decided in the cycle before, and adds those charges itself by comparing the queue, group and port-priority of the two registered charges with those of the cell. The counters take the registered charges one cycle after the decision, so the carve, XOFF and the status registers see the same counts as with an update in the decision cycle.
* Both directions can drop a lossless frame in the same cycle. Admission queues these drops for the LOSSLESS_DROP interrupt and reports them one per cycle, with at most 65,535 pending, beyond which further drops are not counted.
* The queue manager decides whether a frame parks on a remap hold, and which released side list is appended next, one cycle ahead, against the hold state of the enqueue cycle. The enqueue of a frame or a side list therefore starts from registers.
* The carve visits the queue minimums, reservations, headroom limits, pools and headroom region in turn, two cycles each, so a pass takes 362 cycles. A growth therefore waits up to a pass even when its pool has room, and up to two when its pool or the region must grow first, because those come last.
* Remap holds park every frame of the held flow whose epoch is not older than the hold's, so a further commit cannot let the flow pass its parked frames. The epochs are compared in serial order on 16 bits, so the commit check refuses a commit while a hold 32,768 or more epochs old stands, rather than widening the epoch.
* A flow hold matches a frame by its port and flow identifier whether or not the lookup hit, because after the removal of an entry the frames of the flow miss the table. Such a frame is parked only when it goes to the hold's new destination and its PCP is in the hold's set, which holds every PCP except for a hold of a removal. The fallback cannot move while the hold stands, because a PCP entry of the port is refused with HOLD_PENDING, so the destination and set compares only keep each side list to the one queue or group it is appended to. The set bit is selected by the frame's PCP beside the key compare and the epoch compare, so the park decision gains no logic in series. A frame that matches a flow hold is not parked on a PCP hold.
* A hold has one new destination, a queue or a group and class. A unicast frame is parked on the hold's side list in the frame-link memory, and a multicast frame is parked as its copies, linked in the outcome cycle into a side list of the hold in the copy memory of each member port, with the copies fixed at the first cell and counted in the read counts as for queued copies. At the release the unicast side list is spliced onto the new queue, and every member port splices its copy side list onto the queue of the hold's class through its own copy-memory write port, all in one cycle whatever the number of members and parked frames. The cells of a parked multicast frame are returned after the read of its last copy, as for any copy.
* The log row of a removed flow entry does not name the PCP of the flow's frames, and a hold appends its side lists to one destination. A removal therefore gives a hold for each distinct destination of the port's PCP entries, as staged for the commit, with the set of PCPs that name it. The commit check reads the PCP rows of the log first, so the staged PCP table is complete when the flow rows are read. The check forms the candidates of a row (at most eight) in one cycle, and places them in the free slots of their direction in the next, in the order of their lowest PCP and by ranks of the free slots taken a cycle ahead, so a removal takes no more check time than any other row.
* The application of a commit waits while a hold stands whose new queues include a queue that is disabled or belongs to a disabled port, because its parked frames and copies reach that queue, and are flushed, only when they are appended. Each hold keeps its new queues for this check, to which an accepted commit adds the queue of the hold's class on every port it adds to the group of a multicast hold, since the copies of later frames for that port are parked on the hold too. The flush logic takes such a hold as a flush in progress, so the quiet cycles that end the wait start after the hold has ended and its append has been counted.
* Each hold keeps its own 16-bit fence for each of its old queues, loaded when the old epoch of its commit has left ingress and compared in serial order with the queue's count of frames started, returned unsent or flushed. That count is the dequeue count less the frames selected and neither started nor returned, which the transmit side reports per queue. It lags the events by a few cycles, which only delays the end of a hold. The dequeue count alone is not enough, because it counts a frame at selection and a selected frame can still wait behind a pause while a strict queue starts later frames of its flow. A fence shared by the holds of several commits would move with the latest commit and keep earlier holds, and the lossless frames parked on them, long after their own old frames had left.

Time-aware gates
----------------

lub_gate keeps the gate control lists of the ten egress ports in one RAM behind the one-read one-write wrapper, two lists of 32 entries per port, and the initialization pass clears it. Each port has a runtime that holds its current entry, its next entry, and entry 0 of its running and of its pending list in registers. The next entry is prefetched by a round-robin read of the list RAM that the ports share. Entry 0 is kept in registers because the cycle time can cut the last entry of a cycle to less than a clock, which leaves no time to read entry 0 behind it.

A change time needs the remainder of the time from the base time to the earliest change by the cycle time, and the wire time in the lead needs a division of bytes by RATE. Neither uses a divider. One shift-and-subtract unit, shared by the ports in turn, forms one bit of the remainder or quotient a cycle, so that each change time is found within the unit's own work time in the lead.

The lists are never searched while they run. When a change is accepted, and when RATE, ALLOWANCE, HOLD_ADVANCE or WIRE_OVERHEAD of a port changes, one pass over the lists concerned stores what the runtime needs. Per entry and gate it stores the run that follows the entry's end in bytes at RATE, whether hold is set where an open run ends, and the open run that follows the release of that hold. Per entry it stores the time from the entry's end to the start of the next set-and-hold entry, and per gate the longest open run, from which SHORT_GATES is set. Entries cut from the cycle are skipped. The pass of one port takes at most 256 cycles, and the ports share the pass unit in turn.

Each port has one multiplier, which turns the time left in its current entry into bytes at RATE in each cycle. Adding the stored run of each gate gives its room and the bytes until it opens. While a change is pending the same multiplier also gives the bytes up to the change time, taking turns with the current entry. The margin taken off these quantities covers the pipeline from the sampled time of day to the start of a frame.

Hold is set while the hold state of the list is set, or while the next set-and-hold entry that will run starts at most HOLD_ADVANCE ahead. Within the running list that time is the time left in the current entry plus the stored time. Across a change or restart time it is the time to the change time plus the new list's time to its first set-and-hold entry, which entry 0 in registers and its stored time give.

The view of each port is registered in lub_gate, and the transmit units see nothing else of the lists. Each transmit stream makes the gate check in its start arbiter, against the bytes still to send on that stream, next to the pause check. A frame started too long for any window raises the port's overrun back to lub_gate, which counts it. lub_top marks a queue whose gate is closed as paused for its scheduler, so the schedulers are unchanged.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Unit
     - Size
     - Ports per cycle
   * - cell buffer
     - lub_buf
     - 16 banks of 1,024 x 1,024 bits
     - one access per bank
   * - free rings
     - lub_alloc
     - 16 x 1,024 x 10 bits
     - one read and one write per bank
   * - flow buckets
     - lub_cls
     - 2 directions x 2 banks x 256 x 4 entries
     - one read (lookup) and one write (staging) per copy
   * - chain
     - lub_qm
     - 2 directions x 2 copies x 16,384 x 17 bits
     - one read and one write per copy
   * - descriptor
     - lub_qm
     - 2 directions x 16,384 descriptors
     - one read and one write
   * - frame link
     - lub_qm
     - 2 directions x 16,384 x 14 bits
     - one read and one write
   * - copy descriptors
     - lub_qm
     - 8 ports x 1,024
     - one read and one write per port
   * - copy budgets
     - lub_qm
     - 8 ports x 1,024 x 9 bits
     - one read and one write per port
   * - read counts
     - lub_qm
     - 16 x 1,024 x 4 bits, registers
     - two read-modify-writes, one for the read engine and one for the walker
   * - counters
     - lub_csr
     - 380 x 64 bits
     - one read and one write
   * - gate lists
     - lub_gate
     - 10 ports x 2 lists x 32 entries
     - one read and one write

Every array over 4,096 bits is a RAM wrapper that synthesis maps to a macro. The single-port wrapper tiles fakeram7_64x256. The one-read one-write wrapper tiles fakeregfile_64x64 or fakeregfile_32x46, whichever gives the array less area by the macros' abstracts.

Merge FIFO depth
----------------

An RU port closes a cell every 16 beats, and a 129-byte frame closes its second cell one beat after its first. Eight RU ports that end 129-byte frames in the same cycles therefore close 16 cells in two cycles, and the merge, which passes one cell per cycle, takes the last of them 15 cycles later. Each port has at most two cells waiting in that case, plus one for a write held for a cycle in the buffer and one for a stalled lookup, so the FIFOs hold four cells. A DU port closes a cell at most every other cycle, and two DU ports at line rate need 0.49 cells per cycle, so four cells also suffice there.

A cell of 1,124 bits is kept in two register arrays, one for its 1,024 data bits and one for its 100 header bits, which are pushed and popped together. Four cells thus take 4,096 bits of data array and 400 bits of header array, and neither crosses the 4,096-bit line above which arrays are RAM macros. Three whole cells would also fit under the line, but would leave no room for the held write or the stalled lookup of the worst case above.

Throughput
----------

The worst frame size is 129 bytes, which needs two cells for 149 bytes on the wire. At 200 Gb/s per direction that is 336 million cells per second against 400 million cycles, so each direction has 16 % of its cell slots to spare. Discards and flushes use the walker's own chain-memory port and read no buffer data, and the walker counts the cells of flushed copies through a port of the read counts of its own. A DU port at line rate needs one cell every 4.1 cycles, and the read engine can serve one port every other cycle because each cell read waits for the chain read that gives the next pointer. The read engine of the RU ports arbitrates 16 streams, which leaves too little of the cycle of a grant for its chain read to reach the chain memory, so that chain read is registered. The engine therefore serves one stream every third cycle, where an RU port at line rate needs one cell every 16.4 cycles. The budget of a cell comes with its chain entry, so on the RU ports the release report of each read leaves a cycle later than on the DU ports.

Residence-time budget
---------------------

The bound for a lossless frame is 40 cycles from its last beat in to its first beat out, plus the port time of the frames ahead of it (see the interface specification). The schedule time of the time-aware gates is added to the bound outside this budget. The 40 cycles cover the worst path with nothing ahead, which differs between the directions in the merge and in the copies of a multicast frame.

.. list-table::
   :header-rows: 1

   * - Stage
     - Uplink
     - Downlink
   * - rx close of the last cell and FIFO write
     - 2
     - 2
   * - merge wait
     - 16
     - 4
   * - classification pipeline
     - 3
     - 3
   * - admission
     - 2
     - 2
   * - allocation, possible held write, buffer write
     - 2
     - 2
   * - enqueue and head update
     - 1
     - 1
   * - scheduler selection
     - 2
     - 2
   * - the other copies of a multicast frame
     - 0
     - 10
   * - start
     - 1
     - 1
   * - read issue, possible retry, bank port register, bank read
     - 5
     - 5
   * - tx FIFO and first beat
     - 2
     - 2
   * - total
     - 36
     - 34

The uplink merge wait is that of eight RU ports closing 16 cells in two cycles. On the downlink two DU ports that end 129-byte frames in the same cycles close four cells in two cycles, so the last of them waits at most three cycles in the merge. The copies of a multicast frame are linked to their queues in one cycle, and the read engine accepts one selection per cycle, so the last of eight copies is selected seven cycles after the first. The first reads of the copies follow in the same order, because the engine's round robin favours the port after the one it served last, so the continuing reads of the copies already started do not come between them. All copies read the same bank, and a retried read holds the engine for a cycle. Since a tie between the directions alternates, at most every other copy is retried, which adds up to three cycles for the copies ahead of the last. The remaining margin is 4 cycles on the uplink and 6 on the downlink.

Timing constraints
------------------

The core clock (``clk_i``) and the register clock (``pclk_i``) each have a period of 2,500 ps and an uncertainty of 50 ps. The same constraints serve the synthesis of the whole design and the layout of each unit alone, so a unit other than lub_csr has the core clock only.

Every port is timed against the clock of its side with the delays below. In synthesis they count from ideal virtual clocks of the same periods. In the layout of a unit they count from the clock as it arrives at one register of the unit at each corner, because the registers of its neighbours sit behind a tree like its own.

.. list-table::
   :header-rows: 1

   * - Delay
     - Value (ps)
   * - Maximum input delay
     - 750
   * - Minimum input delay
     - 50
   * - Maximum output delay
     - 750
   * - Minimum output delay
     - 0

The hold check of an output asks its data to change no sooner than the uncertainty, less the minimum output delay, after the clock. The minimum input delay is that time, so the hold checks of two units that meet at a port together cover the path between their registers.

The reset inputs are asserted asynchronously. A reset synchronizer takes its reset input in without a timing check and releases it on its own clock, which holds for ``rst_ni`` and ``presetn_i`` at the top level and for ``presetn_i`` in lub_csr. In a unit laid out alone, ``rst_ni`` is the released core reset, which one register of the core reset synchronizer drives to every clear of the unit within a cycle. It is timed like any other input, and its release is checked for recovery and removal at both corners. Its net has no buffers until the repair after placement, so synthesis and placement leave the resets untimed, and the layout times them from the clock tree on.

In lub_csr a request crosses from the register clock to the core clock with its write flag, address, data and strobes, and an acknowledge crosses back with its read data and error. Each flag leaves its register on the same edge as its payload, and the receiving side sees it through a two-register synchronizer no sooner than one period of its own clock later. Every path between the two clocks, the synchronizer inputs included, is therefore held to one period of the receiving clock (2,500 ps), counted without clock latency, and no hold is checked between the clocks.

Synthesis
---------

Synthesis of the full-size default build at the slow corner (``make synth``) times the netlist in two ways. The figure before repair takes the clock as ideal, wires by fan-out alone and the cells as mapped, without the buffers and sizes that layout adds, so a net such as the write address of 32 register-file macros is charged with its whole load from one cell. The layout estimate adds a clock tree, wires by a rough placement, buffers at the ports and buffer trees on wide nets. Because the full design is not laid out, the estimate is the only timing of the paths between units. Each unit is also laid out alone and timed at both corners after repair (``make pnr``). The release counts the estimate of the whole design together with the routed timing of each unit, and the figure before repair is given for reference only.

The tables below come from revision 63bba68, before frame preemption. On revision 87c1e79, release 1.1 with preemption, the estimate meets the clock by 53.5 ps, the four latest paths running within the admission unit from its uplink pipeline to the copy budgets (README, section Measured results).

The synthesis tool gives paths by the estimate only for the design as a whole, at most four of each kind, the worst first. For this design it lists four from register to register, four from port to register, four from register to port and none from port to port. No command of the tool times a chosen end point or unit by the estimate, and its other reports time before repair. The table groups the twelve paths of that report by the unit of their end point, where the outputs of ``lub_top`` count as one group. A unit without a listed path has no slack below that of the fourth register-to-register path (105.6 ps), and a unit listed with a path from a port only may also have an unlisted register-to-register path between 105.6 ps and that path's slack. No end point fails by the estimate. The figures come from ``make synth`` on revision 63bba68, at 2,500 ps.

.. list-table::
   :header-rows: 1
   :widths: 18 28 38 8 8

   * - Unit
     - Start point
     - End point
     - Slack of the path (ps)
     - Worst slack of the unit (ps)
   * - lub_adm
     - ``u_adm.chg_valid_q[1]``
     - ``u_adm.u_carve.step_excess_q[14]``
     - 97.2
     - 97.2
   * - lub_tx (``u_tx_dl``)
     - ``u_recfg.epoch_q[0]``
     - ``u_tx_dl.g_port[5].u_port.run_q[15]``
     - 103.1
     - 103.1
   * - lub_sched
     - ``u_recfg.epoch_q[0]``
     - ``g_sched[6].u_sched.deficit_q[71]``
     - 105.6
     - 105.6
   * - lub_csr
     - ``du_s_tkeep_i[75]``
     - ``u_csr.u_counters.port_frame_inc_q[74]``
     - 125.1
     - 105.6 to 125.1
   * - lub_rx (``g_du_rx``)
     - ``du_s_tkeep_i[75]``
     - ``g_du_rx[1].u_rx.out_cell_q[1089]``
     - 195.4
     - 105.6 to 195.4
   * - outputs of lub_top
     - ``u_tx_dl.g_port[4].u_port.u_egress.beat_q[0]``
     - ``ru_m_tdata_o[260]``
     - 412.7
     - 412.7
   * - lub_alloc, lub_buf, lub_cls, lub_merge, lub_qm, lub_recfg, lub_rx (``g_ru_rx``), lub_tx (``u_tx_ul``)
     - \-
     - \-
     - \-
     - 105.6 or more

The latest paths by the estimate end in chains of full adders: from the valid flags of the accounting changes in the admission unit to the excess sums of its carve step and the headroom of its port-priority copy counts, and from the reconfiguration epoch to the pending-beat count of a downlink transmit port and the deficit of a scheduler queue. The second register-to-register path of lub_adm, to ``u_adm.g_copies.u_copies.pp_headroom_q[204]``, has 103.9 ps.

The same run gave the worst path of each unit before repair below, with 21,331 failing end points and a worst slack of -4,782.6 ps in all. The reports of the run give the worst path into each instance of ``lub_top``, the instances of one generate loop taken together, and every failing end point, from which the counts are taken. The clock is missed before repair, as listed under Known issues in the Lubumbashi-TM verification plan.

.. list-table::
   :header-rows: 1
   :widths: 16 28 40 8 8

   * - Unit
     - Start point
     - End point
     - Slack (ps)
     - Failing end points
   * - lub_alloc
     - ``u_alloc.g_bank[13].u_bank.ring_head_q[2]``
     - write address of the ring memory of bank 13, in each of its 32 macros
     - -4,782.6
     - 2,560
   * - lub_qm (``u_qm_dl``)
     - ``u_qm_dl.u_holds.append_idx_q[1]``
     - write address of the copy-link memory of RU port 0
     - -1,162.1
     - 16,147
   * - lub_csr
     - ``u_csr.u_counters.u_queue_frames.s1_index_q[1]``
     - ``u_csr.u_counters.u_queue_frames.s2_data_q[63]``
     - -387.5
     - 140
   * - lub_recfg
     - ``u_recfg.u_holds.m_need_q[0]``
     - ``u_recfg.u_holds.mask_q[834]``
     - -358.3
     - 1,613
   * - lub_adm
     - ``u_adm.u_pipe_ul.d_idx_q[1]``
     - ``u_adm.g_copies.u_copies.pp_headroom_q[167]``
     - -227.5
     - 364
   * - lub_sched
     - ``u_csr.u_cfg.queue_cfg_q[4181]``
     - ``g_sched[8].u_sched.g_shaper.g_queue[0].u_bucket.tokens_q[21]``
     - -191.4
     - 507
   * - lub_tx (``u_tx_dl``)
     - ``u_recfg.epoch_q[0]``
     - ``u_tx_dl.g_port[3].u_port.run_q[15]``
     - 9.3
     - 0
   * - lub_tx (``u_tx_ul``)
     - ``u_recfg.epoch_q[0]``
     - ``u_tx_ul.g_port[1].u_port.g_queue[4].u_selq.marked_q[1]``
     - 15.0
     - 0
   * - lub_cls
     - ``u_cls.u_stage.req_q[17]``
     - write address of the bucket memory of direction 0, bank 0
     - 34.5
     - 0
   * - lub_buf
     - ``u_buf.bank_we_q[0]``
     - write enable of the first macro of bank 0
     - 64.1
     - 0
   * - lub_rx (``g_du_rx``)
     - ``du_s_tkeep_i[82]``
     - ``g_du_rx[1].u_rx.out_cell_q[1089]``
     - 68.2
     - 0
   * - lub_qm (``u_qm_ul``)
     - ``u_recfg.epoch_q[0]``
     - ``u_qm_ul.u_queues.frames_q[73]``
     - 106.9
     - 0
   * - lub_rx (``g_ru_rx``)
     - ``ru_s_tkeep_i[34]``
     - ``g_ru_rx[4].u_rx.flow_id_q[1]``
     - 258.5
     - 0
   * - outputs of lub_top
     - ``u_tx_ul.g_port[1].u_port.u_egress.beat_q``
     - ``du_m_tkeep_o[64]``
     - 1,010.7
     - 0
   * - lub_merge (``u_merge_ul``)
     - ``u_merge_ul.g_port[0].u_data_fifo.count_q[1]``
     - ``u_merge_ul.out_cell_q[63]``
     - 1,123.4
     - 0
   * - lub_merge (``u_merge_dl``)
     - ``u_adm.u_pipe_dl.u_out.count_q[0]``
     - ``u_merge_dl.out_cell_q[18]``
     - 1,519.3
     - 0
   * - lub_reset_sync (``u_core_reset``)
     - ``u_core_reset.u_sync.meta_q``
     - ``u_core_reset.u_sync.sync_q``
     - 2,307.7
     - 0

Of the failing end points, 2,560 in lub_alloc and 15,815 in the downlink queue manager are address, data and enable pins of macros, whose nets reach every tile of a RAM wrapper. The smaller macros made these tiles two to four times as many. The estimate counts the buffer trees that layout builds on such nets, and none of them is among its latest paths.
