Lubumbashi-TM interface specification
=====================================

Lubumbashi-TM is a store-and-forward shared-buffer traffic manager for a 5G fronthaul aggregator. Eight 25GbE radio-unit (RU) ports and two 100GbE distributed-unit (DU) ports share a buffer of 16,384 cells of 128 bytes (2 MiB). Frames from the RU ports go up to the DU ports (uplink), and frames from the DU ports go down to the RU ports (downlink, the only direction with multicast). Each egress port has two transmit streams for frame preemption (IEEE 802.1Qbu), express and preemptable, which the MAC merge sublayer of IEEE 802.3br joins on the link. Fragmentation, reassembly and verification stay in the MAC. Each egress port can also run a gate control list of IEEE 802.1Qbv against the time of day, which gives chosen priorities windows of the wire to themselves. The block runs on one core clock of 400 MHz, and its registers sit on an APB4 port with a clock of its own.

This document specifies what is seen at the ports and registers, completely enough for a model and tests to be written from it. The register map is in the section Registers, included at the end.

Ports and numbering
-------------------

.. list-table::
   :header-rows: 1

   * - Port index
     - Role
     - Stream width
     - Ingress direction
     - Egress queues
   * - 0 to 7
     - RU, 25GbE
     - 64 bits
     - uplink
     - 0 to 63 (downlink)
   * - 8 and 9
     - DU, 100GbE
     - 512 bits
     - downlink
     - 64 to 79 (uplink)

Queue q belongs to egress port q / 8 and has egress priority q % 8. Each port owns eight queues.

Every egress port sends on two streams of the same width: the express stream (``m``) and the preemptable stream (``pm``). A frame is sent whole on one of them.

Top-level signals
-----------------

All stream, pause, XOFF, time and hold signals are synchronous to ``clk_i``. Array signals carry one element per port, RU ports as ``ru_*[0..7]`` and DU ports as ``du_*[0..1]`` (port 8 + index).

.. list-table::
   :header-rows: 1
   :widths: 22 8 16 54

   * - Signal
     - Dir
     - Width
     - Meaning
   * - clk_i
     - in
     - 1
     - Core clock, 400 MHz.
   * - rst_ni
     - in
     - 1
     - Core reset, active low, asynchronous assertion. Deassertion is synchronized inside.
   * - ru_s_tdata_i, du_s_tdata_i
     - in
     - 64, 512
     - Ingress data. tdata[7:0] is the first byte of the beat.
   * - ru_s_tkeep_i, du_s_tkeep_i
     - in
     - 8, 64
     - Ingress byte enables.
   * - ru_s_tlast_i, du_s_tlast_i
     - in
     - 1
     - Last beat of a frame.
   * - ru_s_tuser_i, du_s_tuser_i
     - in
     - 1
     - Bad frame, sampled with tlast.
   * - ru_s_tvalid_i, du_s_tvalid_i
     - in
     - 1
     - Ingress beat valid.
   * - ru_s_tready_o, du_s_tready_o
     - out
     - 1
     - Ingress beat accepted when high with tvalid.
   * - ru_m_tdata_o, du_m_tdata_o
     - out
     - 64, 512
     - Express egress data.
   * - ru_m_tkeep_o, du_m_tkeep_o
     - out
     - 8, 64
     - Express egress byte enables, all ones except on the last beat of a frame.
   * - ru_m_tlast_o, du_m_tlast_o
     - out
     - 1
     - Last beat of an express frame.
   * - ru_m_tuser_o, du_m_tuser_o
     - out
     - 16
     - Residence time in core cycles on the first beat of each express frame, zero on other beats.
   * - ru_m_tvalid_o, du_m_tvalid_o
     - out
     - 1
     - Express egress beat valid.
   * - ru_m_tready_i, du_m_tready_i
     - in
     - 1
     - Express egress beat taken by the MAC.
   * - ru_pm_tdata_o, du_pm_tdata_o
     - out
     - 64, 512
     - Preemptable egress data.
   * - ru_pm_tkeep_o, du_pm_tkeep_o
     - out
     - 8, 64
     - Preemptable egress byte enables, all ones except on the last beat of a frame.
   * - ru_pm_tlast_o, du_pm_tlast_o
     - out
     - 1
     - Last beat of a preemptable frame.
   * - ru_pm_tuser_o, du_pm_tuser_o
     - out
     - 16
     - Residence time in core cycles on the first beat of each preemptable frame, zero on other beats.
   * - ru_pm_tvalid_o, du_pm_tvalid_o
     - out
     - 1
     - Preemptable egress beat valid.
   * - ru_pm_tready_i, du_pm_tready_i
     - in
     - 1
     - Preemptable egress beat taken by the MAC.
   * - ru_pause_i, du_pause_i
     - in
     - 8
     - Pause state from the MAC. Bit p set means egress priority p is paused by the link partner.
   * - ru_xoff_o, du_xoff_o
     - out
     - 8
     - Bit p requests the MAC to send PFC XOFF for ingress priority (class) p.
   * - tod_i
     - in
     - 64
     - Time of day in nanoseconds from the PTP servo, sampled in each core cycle (see Time-aware gates).
   * - ru_hold_o, du_hold_o
     - out
     - 1
     - Hold request of the port to its MAC merge sublayer, the hold of IEEE 802.3br (see Hold output).
   * - pclk_i
     - in
     - 1
     - Register clock, asynchronous to clk_i, at most the core frequency.
   * - presetn_i
     - in
     - 1
     - Register-domain reset, active low.
   * - psel_i, penable_i, pwrite_i, paddr_i[15:0], pwdata_i[31:0], pstrb_i[3:0], pprot_i[2:0]
     - in
     -
     - APB4 request.
   * - pready_o, prdata_o[31:0], pslverr_o
     - out
     -
     - APB4 response.
   * - irq_o
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set.

Build parameters
----------------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Effect at 0
   * - MCAST_EN
     - 1
     - Multicast logic and memories are removed. A frame classified to a multicast group is dropped.
   * - SHAPER_EN
     - 1
     - Shapers are removed. Every queue and port is always within its rate.
   * - HIST_EN
     - 1
     - The residence-time histogram is removed.
   * - PREEMPT_EN
     - 1
     - The preemptable streams are removed. Their tvalid outputs are held low, and every queue uses the express stream.
   * - GATE_EN
     - 1
     - The time-aware gates are removed. Every gate is open, no frame is checked against a schedule, and the hold outputs are held low.

The registers of a removed feature read as zero and ignore writes. The lean build has all five parameters at 0.

Clocks and resets
-----------------

.. list-table::
   :header-rows: 1

   * - Domain
     - Clock
     - Reset
     - Contents
   * - core
     - clk_i, 400 MHz
     - rst_ni
     - Every datapath unit, the register file, counters and tables.
   * - register
     - pclk_i
     - presetn_i
     - The APB4 slave and its half of the register bridge.

Both resets are active low, asserted asynchronously and released through a synchronizer inside their domain. No port accepts a transfer while the logic behind it is in reset.

A core reset clears every queue, counter, table and register, and returns the epoch to 0. Frames in flight are lost. Both gate control lists of every port are cleared and the gate registers return to their reset values, so every port's gates are off (GATE_CTRL.ENABLE clear) and the hold outputs are low. An egress frame cut by the reset, on either stream, ends without tlast, and the MAC must treat a core reset as an abort of both streams. After the reset the core runs an initialization pass of about 1,100 cycles, or about 300 cycles in a build with MCAST_EN at 0, which has no read counts to clear. Ingress tready and egress tvalid stay low until it completes. Ingress tready rises in the core cycle in which STATUS.INIT_DONE is set, and an access whose setup phase starts 4 or more register clock cycles after that cycle is carried out. The MAC may have been in the middle of a frame when the reset came, and the stream has no start-of-frame flag, so after every core reset each ingress port discards the beats it receives up to and including the first beat with tlast. That fragment is counted as one frame in RX_FRAMES and RX_ERRORS, with its bytes in RX_BYTES (9,216 when it is longer), and produces no cell. Software or the MAC must therefore expect the first frame on each port after a core reset to be discarded, unless the MAC was idle and sends a short frame first.

A register-domain reset alone abandons the APB access in progress and leaves traffic, configuration, counters and the gate schedules untouched. If the access had already reached the core, the core completes it and discards the response. While the core is in reset or initializing, an APB access completes with PSLVERR and has no effect. An access in the first cycle after a register-domain reset ends is carried out normally.

Ingress
-------

A frame is a sequence of beats ending with tlast. Lengths count every byte whose tkeep bit is set. A frame is bad when any of the following holds, and a bad frame is dropped and counted in RX_ERRORS of its port.

.. list-table::
   :header-rows: 1

   * - Check
     - Condition
   * - tkeep
     - A beat has tkeep zero or not contiguous from bit 0, or a beat other than the last does not have every tkeep bit set.
   * - tuser
     - tuser is set with tlast.
   * - runt
     - The frame is shorter than 64 bytes.
   * - oversize
     - The frame is longer than 9,216 bytes. The frame is closed as bad at the first beat that takes it past 9,216 bytes, and the rest of its beats are taken and dropped up to tlast.

Ingress tready is low only during reset, initialization, or while the port's cell FIFO is full. The FIFOs are sized so that traffic within line rate never fills them. The cells of the ports of one direction leave their FIFOs one per cycle through a merge, on their way to classification, admission and the buffer. The merge wait of a frame is the number of cycles its last cell waits on that way, behind other cells or for a buffer write of its direction.

Each frame takes the current epoch (register EPOCH) at its first beat and keeps it. The classification fields are read from the first 128 bytes. The EtherType is at byte 12, or at byte 16 when bytes 12 and 13 hold the VLAN tag 0x8100, in which case the PCP is bits 7:5 of byte 14. An untagged frame takes the port's PORT_CFG.DEFAULT_PRIO as its PCP. When the (inner) EtherType equals FLOW_ETHERTYPE, the 16-bit flow identifier is read big-endian from the two bytes that start FLOW_OFFSET bytes after the end of the EtherType, so at byte 14 + FLOW_OFFSET untagged and 18 + FLOW_OFFSET tagged. With the reset values (0xAEFE and 4) this is the eAxC field of an eCPRI header. A frame whose EtherType differs, or that ends before the identifier, has no flow identifier.

Classification
--------------

A frame is classified once, under the tables of its epoch. The key is ``{ingress port[3:0], flow identifier[15:0]}``, 20 bits. A frame with a flow identifier whose key is in the flow table takes that entry. Every other frame takes the PCP entry of its ingress port and PCP. An entry gives a destination kind (unicast queue, multicast group, or drop), a destination (queue 0 to 79 or group 0 to 63), a class (0 to 7) and a reservation group (0 to 15).

The flow table holds 1,024 entries in 256 buckets of four ways, and an overflow CAM of 16 entries. The bucket of a key is

.. code-block:: text

   bucket[7:0] = key[7:0] ^ key[15:8] ^ {key[19:16], key[19:16]}

so keys of one port collide when the two bytes of their identifiers have the same exclusive-or. A key is placed in its bucket while a way is free and in the CAM otherwise. Each of the tables (buckets, CAM and the ten PCP tables of eight entries) is held in two banks. A frame of epoch e uses bank e[0], and staging writes the bank of the next epoch. After reset the flow table is empty and every PCP entry is a drop with class equal to the PCP, so no frame is forwarded until software has staged and committed a destination.

A frame is dropped at classification and counted in RX_DROPS when its destination is a drop, when a unicast queue is not one of the egress queues of its direction (0 to 63 for frames from DU ports, 64 to 79 for frames from RU ports), when its queue or, under its epoch, its ingress port is disabled, or when it is multicast and has no enabled member (always, with MCAST_EN at 0).

Admission and buffer accounting
-------------------------------

The buffer is divided into four shared pools and one headroom region, whose sizes add up to at most 16,384 cells. Each queue belongs to a pool and has a static minimum carved from it. Each reservation group belongs to a pool and has a reservation carved from it. What is left of a pool is its shared space. Each ingress port-priority (port p, class c, index 8p + c) has a headroom limit carved from the headroom region. A class is lossless when its bit in LOSSLESS_CLASSES is set.

Admission decides for every cell, in arrival order per direction, which budget it is charged to. A cell is charged to the first budget that has room, in this order.

.. list-table::
   :header-rows: 1

   * - Order
     - Budget
     - Taken by
     - Room when
   * - 1
     - queue minimum
     - every class
     - cells of the queue charged to its minimum < its minimum
   * - 2
     - group reservation
     - lossless only
     - cells of the group charged to its reservation < its reservation
   * - 3
     - pool shared space
     - lossy only
     - cells of the queue charged to shared space < alpha x free shared cells of the pool, and the pool has a free shared cell
   * - 4
     - port-priority headroom
     - lossless only
     - headroom cells of the port-priority < its headroom limit

Every budget has a target and a carved amount (see Partition changes), and admission uses the smaller of the two as the limit. The free shared cells of pool k are F = carved size of pool k, less the carved minimums of its queues and the carved reservations of its groups, less the shared cells charged in k. The shared-space test is F > 0 and shared cells of the queue < floor(F x 2^a / 64), where a is the queue's ALPHA code (0 to 9, so alpha runs from 1/64 to 8, and codes above 9 act as 9). The product is formed by shifting.

The accounting identity of a frame is fixed at its first cell: its queue, the pool of that queue, its group, ingress port and class, whether the class is lossless, and the queue's alpha code. A multicast frame is stored once and each of its cells is charged once, to the budgets of the queue of its lowest member port that is enabled under the frame's epoch, with the entry's class as priority. That queue is chosen before the copies are decided (see Multicast), so it stays the same when that member's copy is refused. The cells of a multicast frame are counted in MC_CELLS and in the QUEUE_DEPTH of no queue, so a member queue never shows cells that another port's copy still holds.

When both directions decide a cell in the same cycle, the uplink is charged first, so two cells never take the last unit of one budget. A release reaches admission two cycles after the cell is read out or discarded. The exact cycle in which a budget frees up is therefore not visible at the ports, and a model must accept a drop decided against the occupancy of any of the last few cycles. A cell with no budget is dropped with the rest of its frame, and the frame is never enqueued. The walker returns the cells of such a frame, or of a bad frame, that were already written, after the frames and copies it took before (see Enables and flushes). Their budgets reach admission within 2 cycles per cell walked plus 24 cycles after the last beat of the frame is accepted. The merge wait of the frame is added to this, and so are the cycles in which the walker waits for a descriptor read behind a head refill, as for a flush. A dropped lossless frame is counted, and sets IRQ_STATUS.LOSSLESS_DROP. Each cell's charge is recorded with it, and the same charge is returned when the cell is read out or discarded.

Lossless cells are never charged to shared space, so lossless occupancy never exceeds the minimums, reservations and headroom.

Flow control
------------

Each lossless ingress port-priority keeps its occupancy (lossless cells charged and not yet returned). Its cell state is set when the occupancy reaches the XOFF threshold of PP_THRESH or when any of its cells is charged to headroom. It is cleared when the occupancy is below the XON threshold and its headroom charge is zero. Between the two it keeps its value.

A port-priority of a DU port also has a copy state for its multicast copies. The copy state is set when its lossless copies held on all RU ports (PP_COPIES) reach the XOFF threshold of PP_THRESH, read as a number of copies, or when one of its copies is charged to the copy headroom of a member port (see Multicast). It is cleared when none of its copies is held in copy headroom on any port and its lossless copies held on all ports (PP_COPIES) are below the XON threshold of PP_THRESH, read as a number of copies. Between the two it keeps its value. The copy state of an RU port-priority is always clear.

The XOFF output bit of a port-priority is high while its cell state or its copy state is set. XOFF follows a charge about two cycles after the cell or copy is decided. XOFF can change in the middle of a frame. The link partner finishes the frame it is sending, and the headroom absorbs it. A disabled port holds its XOFF outputs low.

A pause-state bit set on an egress port stops new frames of that priority from being selected or started on the port. A frame already started is never cut.

Queueing and egress
-------------------

A frame is stored whole before it is scheduled. It is enqueued in the cycle after its last cell is written, at most 8 cycles after its last beat is accepted plus its merge wait (see Ingress). Frames of one queue leave in the order they were enqueued. Frames of one ingress port that go to one queue are enqueued in their arrival order, so per-flow order holds.

Each egress port has its own scheduler over its eight queues, which makes at most one selection per cycle. A selection names a queue and the stream that will carry its frame. A queue is eligible when it holds a frame, its priority is not paused, its gate is not closed (see Gate check), it is enabled, the port is enabled, it is on its configured stream (see Transmit streams), and (with SHAPER_EN) neither its shaper nor the port's shaper is negative. Queues with QUEUE_CFG.STRICT set are served first, highest priority first, on the express stream. The remaining queues of each stream share that stream by byte-deficit round robin. A queue is served while its deficit is positive, and the head frame's length is subtracted when it is selected. When no eligible queue of a stream has a positive deficit, the quantum of each queue of that stream is added to its deficit. Over a long window each backlogged queue therefore gets a share of its stream's bytes proportional to its quantum.

A token-bucket shaper adds its rate (bytes per cycle, 16 fraction bits) every cycle up to its burst, and subtracts the frame length plus the port's WIRE_OVERHEAD when a frame is selected. A rate of zero turns the shaper off.

The scheduler decides on backlogged queues, those holding at least one frame. The strict winner is the highest-priority backlogged eligible strict queue, and while its head frame is not yet ready for selection nothing else is selected on either stream. Among the other queues, the round robin of each stream starts its scan at the queue it served last on that stream, going up in priority and from 7 back to 0, and at priority 0 after a core reset. The queue served last thus keeps its turn while its deficit stays positive. Deficits are kept per queue. They are signed, start at zero, and are updated in each cycle by exactly one of the rules below.

.. list-table::
   :header-rows: 1

   * - Condition in the cycle
     - Update
   * - a round-robin frame of queue q is selected
     - deficit[q] is reduced by the frame length, and q becomes the last served queue of its stream
   * - backlogged eligible non-strict queues of a stream exist and none of them has a positive deficit
     - every backlogged queue of that stream with a deficit of zero or less gets its quantum added
   * - a non-strict queue is not backlogged
     - its deficit returns to zero

The wire overhead is not charged to the deficit, so shares are in frame bytes. A non-strict queue with a quantum of zero is never served. A shaper bucket is charged with the frame length plus WIRE_OVERHEAD when a frame of its queue, or for the port bucket any frame of the port on either stream, is selected. The port bucket is charged one cycle later and can fall to two frame costs below zero.

A frame is started when its first cell is read. Each stream selects further lower-class frames only while the beats it still has to send are below its own look-ahead threshold of 8 beats. In a cycle where both streams could select a round-robin frame, the express stream selects. Lossless (strict) frames are started first, so a lossless frame waits behind at most one lower-class frame already started. Selected frames of a paused priority are not counted in the beats still to send. Pause and port enable are checked again when a selected frame is started. A selected frame of a paused priority waits, and one of a disabled port or a flushed queue is returned to the buffer unsent. A waiting frame holds back only later frames of its own queue, so the other priorities of the port are selected and started on either stream as if it were not there. Each stream starts its own frames. Among the selected frames of the queues on a stream that may start, a strict frame starts first, highest priority first, and the others start in round-robin order of their queues. A frame that has started is always sent whole on its stream.

On egress, the beats of a frame are sent back to back on its stream while the MAC takes the beats of the port's two streams together at no more than the port's line rate, that is, over any run of cycles no more than the bytes of the line rate plus one beat (see Residence time). A MAC that takes them faster can see tvalid low between two beats of a frame. tkeep is all ones except on the last beat. tuser carries on the first beat of every frame, on either stream, the residence time, the number of core cycles from the cycle in which the frame's last beat was accepted at ingress to the cycle in which its first beat is first presented at egress, saturating at 65,535. Every frame of either stream is counted in the residence-time histogram. TX_FRAMES and TX_BYTES count the frames of the express stream, and TXP_FRAMES and TXP_BYTES those of the preemptable stream.

Transmit streams
~~~~~~~~~~~~~~~~

The PREEMPT register of each port gives the preemptable priorities of the port (MASK) and whether preemption is in use on its link (ACTIVE). Software sets ACTIVE from the result of the MAC's verification. The configured stream of a queue is the preemptable stream when ACTIVE of its port is set, the MASK bit of its priority is set and its QUEUE_CFG.STRICT is clear. Otherwise it is the express stream, so strict queues, which carry the lossless and control classes, always use the express stream. ACTIVE is clear after reset, and a port whose ACTIVE bit has stayed clear since the core reset never uses its preemptable stream and behaves exactly as a port without preemption.

Each queue is on one stream at a time, its current stream, and every queue is on the express stream after a core reset. PREEMPT is a plain register and takes effect at once. A queue moves to its configured stream in a cycle in which none of its frames is selected on its current stream, or started there and not ended. A frame has ended once the MAC has taken its last beat. While the current stream of a queue differs from its configured stream the queue is not eligible, so its next frame is selected only after the move. The selected and unfinished frames of a queue are therefore all on one stream, and the frames of a queue reach the wire in queue order. A write that clears ACTIVE or a MASK bit lets the frames already selected on the preemptable stream be sent there.

The two streams of a port are independent at egress. A stream whose sink is stalled never holds back the selection, the start or the cell reads of the other stream, so the MAC can hold the preemptable stream for any time without delaying an express frame. A disabled port finishes the frame in progress on each stream and then starts no new one on either.

Residence time
--------------

Every lossless frame leaves within 40 cycles of its last beat in, plus the port time of the lossless frames ahead of it on its egress port and of one lower-class frame already started on either stream of that port when it was enqueued. The port time of a frame is its length plus 20 bytes of wire overhead at the port's line rate (7.8125 bytes per cycle for an RU port and 31.25 bytes per cycle for a DU port). A cycle in which the MAC holds the express tready low while an express beat is offered is MAC time, and it is added to the bound of every frame waiting on that express stream. The bound applies to frames of a lossless class in a strict queue (QUEUE_CFG.STRICT), which is how lossless classes are meant to be mapped, and assumes no pause and no remap hold on the frame's flow. It holds whatever the preemptable sink does. On a port whose gates are enabled, the schedule time of a frame is added to its bound. That is every cycle in which the frame waits at the head of its selected-frame FIFO because its gate is closed, or open without room for it. With that time added the bound keeps its form, because a lower-class frame does not start on the express stream while a waiting strict queue's gate would open before that frame ends (see Gate check).

MAC merge sublayer
------------------

The MAC merge sublayer joins the two streams of a port on the link, and fragments, reassembles and verifies as IEEE 802.3br specifies. The block relies on the following behaviour of it.

* It may hold the preemptable tready low at any time, in the middle of a frame too, for as long as it likes.
* It may hold the express tready low while it finishes a fragment of a preemptable frame.
* It never preempts a preemptable frame whose last beat it has taken. A frame on either stream has therefore ended on the wire once its last beat is taken.
* While the port's hold output is high, it ends the preemptable fragment on the wire as soon as it may and sends no preemptable data. The block expects the wire to carry no preemptable data once HOLD_ADVANCE has passed since hold rose, and software sets HOLD_ADVANCE to cover the longest time the MAC may take to end a fragment.

A MAC without a merge sublayer is connected to the express stream alone. The port's ACTIVE bit is then left clear, and its preemptable stream stays idle.

Time-aware gates
----------------

Each egress port has eight gates, one for each egress priority, and can run a gate control list that opens and closes them against the time of day. A closed gate keeps new frames of its queue from starting, and a frame starts only if it will have ended on the wire before its gate closes. A started frame is never stopped by a gate, and no frame is dropped by the gate rules. The gate registers of a port (see Gate registers) are plain registers with a timed change, which the epoch commit does not stage.

With GATE_CTRL.ENABLE clear all gates of the port are open, no frame is checked, the hold output is low, and the port behaves as in a build with GATE_EN at 0. Clearing ENABLE stops the operating list and drops a pending restart. OPER_STATE.RUNNING and STEP_PENDING clear, while OPER_STATE.ENTRY and the other OPER registers keep their last values. Once ENABLE is set the gates take the states of GATE_CTRL.ADMIN_GATES, with no list running, until a change takes effect.

Time of day
~~~~~~~~~~~

The PTP servo outside the block gives the time of day on ``tod_i`` in nanoseconds. Between two consecutive core cycles it normally advances by 0 to 64 ns, which is 2 or 3 ns at 400 MHz with room for the servo's adjustments, so a servo that slews within that limit does not disturb a schedule. A move backward, or forward by more than 64 ns between two consecutive cycles, is a time step (see Time steps).

Gate control lists
~~~~~~~~~~~~~~~~~~

Each port holds two lists of up to 32 entries. Software writes the administrative list (ADMIN_BASE_LO, ADMIN_BASE_HI, ADMIN_CYCLE, ADMIN_LENGTH and the entry registers), and the operating list runs, with its base time, cycle time and length shown in the OPER registers. The two swap when a change takes effect. From then on the administrative registers read the list that was operating before, or zeros if none was, and software rewrites what it wants to change next.

A list has a length n, a base time B and a cycle time T in nanoseconds, and entries 0 to n-1. Entry i gives the gate states G_i (bit g set opens the gate of priority g), an operation and an interval D_i in nanoseconds. The operation also sets the hold state of the list, which is clear when a list starts to run and drives the hold output (see Hold output).

.. list-table::
   :header-rows: 1

   * - OP
     - Operation
     - Hold state
   * - 0
     - set gates
     - kept
   * - 1
     - set and hold
     - set
   * - 2
     - set and release
     - cleared
   * - 3
     - taken as set gates
     - kept

A list runs in cycles. Once a change has taken effect at time C, its cycles start at C, C + T, C + 2T and so on. In a cycle that starts at S, entry i starts at S_i and ends at E_i.

.. code-block:: text

   S_i     = S + D_0 + ... + D_(i-1)
   E_i     = min(S_i + D_i, S + T)      for i < n-1
   E_(n-1) = S + T

An entry with S_i >= S + T does not run in that cycle. Intervals that add up to more than T are therefore cut at the end of the cycle, and when they add up to less, the gates of the last entry stay until the end of the cycle. From S_i to E_i the gate states are G_i. A gate takes its new state in the first core cycle in which the sampled ``tod_i`` is at or past the start of the new entry, or up to 8 cycles later. The gate check does not rely on that delay, because it counts its bytes from the times of the list.

The open run of a gate is the time from when it opens to when it next closes. A run of a gate that is open both at the end of a cycle and in entry 0 goes on into the next cycle.

List changes
~~~~~~~~~~~~

Software writes the administrative list with its base time, cycle time and length, and then writes CONFIG_CHANGE with bit 0 set. A write with bit 0 clear does nothing. The request is checked in the core cycle of the write, at time of day t0, in the order below, and the first failure is reported in CHANGE_STATUS.CODE. A refused request changes nothing and sets GATE_EVENTS.REFUSED. An accepted one sets CHANGE_STATUS.PENDING, and CODE reads PENDING.

.. list-table::
   :header-rows: 1

   * - Order
     - Code
     - Refused when
   * - 1
     - REFUSED_PENDING (3)
     - a change, or a restart after a time step, is pending
   * - 2
     - REFUSED_DISABLED (7)
     - GATE_CTRL.ENABLE is clear
   * - 3
     - REFUSED_LENGTH (4)
     - ADMIN_LENGTH is 0 or above 32
   * - 4
     - REFUSED_INTERVAL (5)
     - the interval of one of the entries 0 to ADMIN_LENGTH - 1 is under 64 ns
   * - 5
     - REFUSED_CYCLE (6)
     - ADMIN_CYCLE is under 64 ns

The change takes effect at its change time C, the first cycle start of the new list at or after both its base time and X = t0 + L. The lead L lets the frames started before t0 end on the wire before C, and gives hold its advance.

.. code-block:: text

   L = 4096 + HOLD_ADVANCE + W
   C = B                                     when B >= X
   C = X + ((T - ((X - B) mod T)) mod T)     otherwise

The first term of L, 4,096 ns, is the unit's own work, and C is known within that time of t0. W is the wire time at RATE, in nanoseconds rounded up, of 9,216 + WIRE_OVERHEAD + ALLOWANCE bytes and the egress FIFO of one stream, which holds 256 bytes on an RU port and 1,024 bytes on a DU port. Once C is known, CHANGE_STATUS.TIME_KNOWN is set and CHANGE_TIME holds it. For example, an RU port with the reset RATE of 3.125 bytes per ns, WIRE_OVERHEAD 20, ALLOWANCE 0 and HOLD_ADVANCE 0 has W = 3,038 ns (9,492 bytes) and L = 7,134 ns. A change to a list with B = 0 and T = 1,000,000 requested at t0 = 10,000,500 has X = 10,007,634 and takes effect at C = 11,000,000.

Until C the gates follow the old list, or ADMIN_GATES when no list runs, and the gate check counts C as a close. In the first core cycle with ``tod_i`` at or past C, the new list becomes the operating list and starts its first cycle at C with entry 0, and the cycle of the old list is cut there. CHANGE_STATUS.CODE then reads DONE, PENDING clears, OPER_STATE.RUNNING is set and GATE_EVENTS.CHANGED is set.

Gate check
~~~~~~~~~~

The transmit unit checks the frame at the head of each queue's selected-frame FIFO in each cycle against the gate of the queue's priority. The quantities below are formed per gate g from the true times of the list, in bytes at the port's RATE. Each saturates at 65,535 and is never below 0. The margin is the bytes of 32 ns at RATE, which covers the pipeline that forms them.

The quantities are formed from a sample of ``tod_i`` up to 8 cycles old, and the margin covers that age while ``tod_i`` advances by at most 4 ns a cycle. room, until open and relief may read 0 for up to 8 cycles after a gate opens, after a change or restart takes effect, after a CONFIG_CHANGE is accepted and after a time step, and for 12 cycles after a RATE write. Relief is not given in the first cycle of a list after a change or restart. These zeros only make the check stricter.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Quantity
     - Value for gate g
   * - open
     - The gate state now, ADMIN_GATES bit g while no list runs.
   * - room
     - For an open gate, the bytes from now until the gate closes, less ALLOWANCE and the margin. The gate closes at the end of its open run in the operating list, or at the change or restart time when that comes first. While a change is pending with C known, a gate that is open up to C and is opened by entry 0 of the new list gets the new list's open run from C in addition. While C is not yet known X takes its place. The addition is made only for a change with C known, never for a restart. A gate that never closes reads 65,535, and a closed gate reads 0.
   * - relief, relief room
     - Relief is set when the hold state is set in the entry that ends the open run, and the gate is open in the set-and-release entry that ends that hold. Relief room is then the bytes of the open run that starts at that release, less ALLOWANCE. Both are 0 otherwise, and while a change or a restart is pending.
   * - until open
     - For a closed gate, the bytes from now until the gate next opens, or until the change or restart time when that comes first, less ALLOWANCE and the margin. For an open gate it equals room.
   * - longest
     - The longest open run of the gate in the operating list, less ALLOWANCE and the margin. It reads 65,535 when the gate never closes or no list runs.

Let a frame of queue q have len bytes, let o be the port's WIRE_OVERHEAD, and let A be the bytes still to send of the frames already started on the frame's stream. A may be counted in whole beats of the stream. The quantities are those of gate q, the gate of the queue's priority.

* The frame fits when gate q is open and len + o + A <= room.
* On the preemptable stream of a port with PREEMPT.ACTIVE set, the frame also fits when relief is set, A + HOLD_BYTES <= room and len + o - HOLD_BYTES <= relief room.
* The frame is too long when len + o > longest.

A frame starts when it fits. A frame that is too long starts when its gate is open and its stream has no frame started and unsent and none being read. Such a start adds one to GATE_OVERRUNS of the port and sets GATE_EVENTS.OVERRUN. The check is made in every cycle, so a frame that a change of the list or of a register makes too long while it waits is started in this way and does not block its queue.

On the express stream a waiting strict queue also holds back lower frames. Let w be a strict queue whose selected frame at the head of its FIFO is not paused and may not start because of its gate, which is closed, or open while the frame neither fits nor may start as too long. A frame of a queue that is not strict, or strict and of lower priority than w, then starts on the express stream only if len + o + A is at most until open of gate w. When gate w is open this keeps the lower frames within its open time.

A frame that may not start waits in its selected-frame FIFO and counts as paused for the look-ahead. It leaves the sum of beats still to send and returns to it as when a pause is cleared. The scheduler treats a closed gate as received pause, so a queue whose gate is closed is not eligible, and a selected frame whose gate closes waits without holding back other queues. The frames of a queue still leave in queue order, across both streams.

SHORT_GATES (see Gate registers) shows the gates whose longest open run is too short for the longest frame, whose frames will overrun.

Hold output
~~~~~~~~~~~

The hold output of a port can be high only while its PREEMPT.ACTIVE and GATE_CTRL.ENABLE are set. It is then high at time t when the hold state of the list is set at t, or when the next set-and-hold entry starts at most HOLD_ADVANCE after t. The entries counted are those that will run, which are the entries of the operating list up to the time of a pending change or restart and those of the new list from that time. The hold state is clear while no list runs.

Hold therefore rises HOLD_ADVANCE before the start of a set-and-hold entry, however many entries lie between, and falls at the start of a set-and-release entry. It stays high through a set-and-release entry that starts at most HOLD_ADVANCE before the next set-and-hold entry. When the list of a pending change or restart begins with a set-and-hold entry, hold rises HOLD_ADVANCE before C, which is known by then because the lead contains HOLD_ADVANCE.

Hold is a registered output. It changes in the first core cycle in which the sampled ``tod_i`` is at or past the time at which it is due to change, or up to 3 cycles later. Software includes these cycles in its margin of HOLD_ADVANCE. OPER_STATE.HOLD shows the output.

Time steps
~~~~~~~~~~

A time step is seen in the cycle in which ``tod_i`` moved backward, or forward by more than 64 ns, since the cycle before. It sets GATE_EVENTS.STEP on each port whose ENABLE is set.

On a port with a running list and neither a change nor a restart pending, a step schedules a restart. The restart is a change to the same list, with the same base time, cycle time and entries, requested at t0 equal to the time of day after the step, and its change time is found as under List changes. While it is pending, OPER_STATE.STEP_PENDING is set, the gates and the hold state keep the state they had, and the gate check takes the restart time as a close of all gates, X until C is known and C from then on. At C the list starts again from entry 0, STEP_PENDING clears and GATE_EVENTS.CHANGED is set.

A restart leaves CHANGE_STATUS.PENDING and CODE as they were, and TIME_KNOWN and CHANGE_TIME report its change time as they do for a change. It runs the operating list again and leaves the administrative list in place, which software may write while the restart is pending.

On a port with a pending change or restart, a step starts the search for C again, with t0 equal to the time of day after the step, and TIME_KNOWN is clear until the new C is known. The gates and the hold state then stay as they are until C, as for a restart. On a port with no running list and no pending change, a step has no other effect.

Resets under a running schedule
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A core reset stops the lists and cancels pending changes and restarts. After it all gates are open, because ENABLE is clear, until software enables the port's gates and requests a change again. Frames cut by the reset end as described under Clocks and resets.

A register-domain reset leaves the gates running. Lists run on, and a pending change or restart takes effect at its change time. A CONFIG_CHANGE write whose access had reached the core is carried out, and its result is in CHANGE_STATUS.

Multicast
---------

Downlink frames can go to a multicast group of RU ports (MC_GROUP registers, staged like the tables). The frame is stored once, and a copy of it is linked on each member port that accepts it. The members of a frame are those of its group that are enabled under the frame's epoch. A frame with no such member is dropped at classification. Each copy is queued on its member port in the queue of that port with the entry's class as priority (queue 8 p + class), and the cells are returned when every copy has read them or been flushed. The cells are charged once (see Admission and buffer accounting).

A copy counts as one frame in the queue it is linked to. It adds one to QUEUE_FRAMES and ENQ_FRAMES of that queue when it is linked, and when it is taken for sending or flushed it adds one to DEQ_FRAMES and leaves QUEUE_FRAMES. ENQ_BYTES counts the frame once, in the queue that its cells are charged to.

Copy budgets
~~~~~~~~~~~~

Each RU port has 1,024 copy descriptors and admits copies against budgets counted in copies. The budgets of port p are the copy reservation COPY_RESV[p] and the copy headroom COPY_HEADROOM[p], which take lossless copies, and the lossy copy threshold COPY_LOSSY[p]. They are plain registers and take effect at once. A value below the copies already held refuses new copies until the count falls below it, and removes no copy.

The copies of a frame are decided at its first cell, one member at a time and independently of each other, against the counts of that member port. A copy is lossless when the frame's class is lossless at its first cell. The copies of a port outside copy headroom, O, are those charged to its copy reservation and its lossy copies. A copy is charged outside copy headroom only while O + COPY_HEADROOM is below 1,024, so that the descriptors left free always cover the copy headroom not yet taken.

.. list-table::
   :header-rows: 1

   * - Order
     - Copy
     - Outcome
   * - 1
     - any
     - refused when the port already holds 1,024 copies
   * - 2
     - lossless
     - charged to the copy reservation when the port's copies charged to it are fewer than COPY_RESV and O + COPY_HEADROOM < 1,024
   * - 3
     - lossless
     - charged to the copy headroom when the port's copies charged to it are fewer than COPY_HEADROOM
   * - 4
     - lossless
     - refused
   * - 5
     - lossy
     - charged to the lossy copies when the port's lossy copies are fewer than COPY_LOSSY and O + COPY_HEADROOM < 1,024, and refused otherwise

A refused copy adds one to COPY_DROPS of its port, and a refused lossless copy sets IRQ_STATUS.LOSSLESS_DROP. The frame goes on to the members whose copies were accepted. When no copy is accepted, the frame is dropped at its first cell, counted in RX_DROPS, and names no queue. The copies are decided before the first cell is charged. When that cell finds no cell budget, the frame is dropped and its accepted copies are not taken. No copy is decided for a frame that is dropped at classification, or for a bad frame that ends in its first cell.

A copy holds its budget from its first cell until it is taken from its queue for sending (selected, whether it is then sent or returned unsent), until it is flushed, or until its frame is dropped after its first cell. A copy's descriptor is free by then, so the copies held by a port never exceed its 1,024 descriptors. A return reaches admission a few cycles after the event, and a model must accept a copy decided against the counts of any of the last few cycles, as for cells.

By these rules a lossless copy is refused only when the port's copy headroom is full or the port holds 1,024 copies. The second case with copy headroom unused arises only after COPY_HEADROOM is raised while fewer descriptors than the increase are free. Otherwise, when COPY_HEADROOM is above zero, a port refuses a lossless copy only while its copy headroom is full, and so while the copy state of each port-priority with a copy in that headroom is set.

Software keeps COPY_RESV + COPY_HEADROOM + COPY_LOSSY of each port at or below 1,024, so that the reservation and the copy headroom are always available to lossless copies. While the sum is at most 1,024 and each count is within its budget, the condition on O never refuses a copy that its budget has room for. A larger sum, or a budget lowered below its count, lets lossy copies hold descriptors that the reservation counts on, and both arise for a while when the budgets are rewritten one register at a time. No error is reported. The lossless copies that the condition on O keeps out of the reservation then go to copy headroom. For example, port 0 has COPY_RESV 100, COPY_HEADROOM 100 and COPY_LOSSY 824, and holds 824 lossy and 50 lossless copies when software writes COPY_LOSSY 324 and then COPY_RESV 600. Of the next lossless copies, 50 are charged to the reservation, the next 100 to copy headroom, which raises XOFF, and the rest are refused until copies are returned. The reset values are 512, 256 and 256.

COPY_USED and COPY_LOSSY_USED show the copies held by each port, and PP_COPIES the lossless copies of each DU port-priority.

Reconfiguration
---------------

Software changes tables, enables and the partition while traffic runs, with three calls built from register accesses.

Stage, for example ``stage flow 0x0123 queue 5`` on ingress port 9:

#. Read STAGE_STATUS until BUSY is 0.
#. Write STAGE_KEY = 0x0009_0123 (port in bits 19:16, flow identifier in bits 15:0).
#. Write STAGE_DEST = 0x0000_0500 (unicast, queue 5, class 0, group 0). The class and group go in their fields.
#. Write STAGE_CMD = 1.
#. Read STAGE_STATUS until BUSY is 0. ERROR 0 means the entry is staged, and LOG_COUNT has grown by one unless the key was already staged.

Commit, for example ``commit ports 0x200``, which returns epoch 7 when the current epoch is 6:

#. Write COMMIT = 0x0000_0200.
#. Read COMMIT_STATUS until CHECKING is 0.
#. With ERROR 0 the commit was accepted and EPOCH holds the new epoch. Otherwise ERROR, OVER and OVER_INDEX give the reason, nothing was applied, and the staged entries are kept.

Wait, for example ``wait 7``:

#. Read APPLIED_EPOCH until it is 7 or later in serial-number order on 16 bits. Instead of polling, software can enable IRQ_STATUS.COMMIT_APPLIED and wait for the interrupt.

To drain a radio port p, software writes PORT_ENABLE with bit p clear, commits with bit p in the mask, waits, and then reads zero in QUEUE_DEPTH and QUEUE_FRAMES of the port's queues and zero in COPY_USED[p]. FREE_CELLS reads 16,384 when no other traffic is present and no other port holds copies of the multicast frames that the port held.

Staging
~~~~~~~

A flow entry is staged into the way or CAM entry that already holds its key, else the lowest free way of its bucket, else the lowest free CAM entry, in the bank that the next epoch will use. A removal clears the entry that holds the key. A PCP entry replaces the entry of port key[19:16] and PCP key[2:0]. Every staged entry takes a row of the 32-row staging log with its old and new contents, and staging a key that already has a row updates that row. An abort restores every logged entry to its old contents and empties the log.

A staging command takes a few core cycles, during which STAGE_STATUS.BUSY is set. A write to STAGE_CMD while BUSY is set completes with PSLVERR and has no effect. The errors are checked in the order BUSY, ARG, ABSENT, FULL, LOG (see Error codes), and the first that applies ends the command. A command that ends with an error changes nothing.

Commit checks
~~~~~~~~~~~~~

A commit request is checked in the order below, and the first failure is reported. The first three are decided at once, and the others take between 100 and 135 core cycles, during which COMMIT_STATUS.CHECKING is set. While CHECKING is set, a second write to COMMIT and any write to a staged register complete with PSLVERR and have no effect.

.. list-table::
   :header-rows: 1

   * - Order
     - Code
     - Refused when
   * - 1
     - BUSY (1)
     - the previous accepted commit has not completed or has not been applied, or a hold stands whose epoch is 32,768 or more before EPOCH
   * - 2
     - STAGING (7)
     - a staging command or a replay is running
   * - 3
     - UNNAMED_PORT (2)
     - a staged flow or PCP entry belongs to an ingress port outside the mask
   * - 4
     - OVERCOMMIT (3)
     - for some pool k the minimums of the queues in k plus the reservations of the groups in k exceed POOL_SIZE[k] (OVER 1, OVER_INDEX k, lowest k first), else the headroom limits together exceed HEADROOM_REGION (OVER 2), else the pool sizes plus the headroom region exceed 16,384 (OVER 3)
   * - 5
     - REMAP_FULL (4)
     - the remaps need more holds in one direction than that direction has free (16 per direction)
   * - 6
     - HOLD_PENDING (5)
     - a logged flow or PCP entry names a key that still has a hold from an earlier commit, a logged flow entry belongs to an ingress port one of whose PCP entries still has such a hold, or a logged PCP entry belongs to an ingress port one of whose flow entries still has such a hold

A commit with nothing staged is allowed and still advances the epoch.

Commit timing
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Point
     - When
     - What happens
   * - acceptance
     - end of the checks
     - EPOCH increments in the next cycle, and every frame whose first beat is accepted after that takes the new epoch, on every port. The staged partition is loaded for carving, the port enables and multicast groups take effect for frames of the new epoch, and the queue enables take effect at once. The holds of the commit become active. CROSS_TIME of every port reads 0xFFFF.
   * - crossing of a named port
     - its ingress has no frame of the old epoch between first beat and its outcome, and its express stream has been between frames at least once since the acceptance (the preemptable stream counts as crossed at the acceptance)
     - CROSS_TIME of the port holds the core cycles since acceptance, saturating at 0xFFFE.
   * - completion
     - every frame of the old epoch on every port has reached its outcome, and the staging log has been copied into the old bank
     - Staging is open again.
   * - application
     - every named port has crossed, the completion has happened, and every disabled queue and queue of a disabled port is empty, the walker has taken every frame and copy flushed from them, no frame is open on either stream of a disabled port, and every hold with a disabled queue among its new queues has ended (see Enables and flushes)
     - APPLIED_EPOCH takes the commit's epoch and IRQ_STATUS.COMMIT_APPLIED is set. COMMIT_STATUS.BUSY clears once completion and application have both happened.

Each named port crosses within 1,300 cycles of acceptance when the frames in progress arrive and leave at line rate. The return of cells after a flush runs at about one cell per cycle and is not part of the crossing.

Remap holds
~~~~~~~~~~~

A staged entry gives a remap hold, so that the order of its flow is kept on every egress port, when its frames have one new destination and the entry had an old queue that is not among the new queues. A destination is a queue, or a multicast group with a class, whose queues are the queue of that class on each member port of the group as staged for the commit, enabled or not. The old queues of an entry are the queues of its old destination under the group memberships in force, or for a flow that had no entry every queue that the port's committed PCP table reaches, where a multicast PCP entry counts as the queue of its class on every RU port. A PCP entry gives a hold keyed by port and PCP. The new destinations of a removed flow entry are those of its PCP fallback, read from the port's PCP table as staged for the commit, so that a PCP entry staged in the same commit is the one its frames will find. A removal gives one hold for each distinct destination that the port's PCP entries reach (a queue, or a group and class in the build with MCAST_EN), keyed by the flow and the set of PCPs whose entries name that destination, with the flow's old queues as the old queues of each. PCP entries that drop reach no destination and give no hold. Each such hold counts against the holds of its direction (REMAP_FULL), and a destination whose queues include every old queue gives no hold, as for any entry. A flow entry staged and removed again before the commit leaves a log row with no entry in either bank, and that row is the removal of a flow that had no entry, so its old queues are every queue that the port's committed PCP table reaches. A hold thus names its key, the commit's epoch, its old queues and its new destination.

While a hold is active, frames of its flow (or of its port and PCP, for frames that miss the flow table and match no flow hold) whose epoch is the commit's or a later one wait on the hold instead of entering their queues. A flow hold also takes the frames of its flow that miss the flow table and are bound for its new destination, as after the removal of the flow's entry. A hold of a removal takes only the frames whose PCP is in its set. A multicast frame waits as its copies, one for each member port, which are fixed at its first cell as for every multicast frame, and its cells are returned when its last copy has been read or flushed.

The outcome of a frame is its enqueue, its wait on a hold, or its drop, so a frame parked on a hold is no longer in flight. The drain point of a commit is the first cycle after its acceptance in which no frame of an older epoch is between its first beat and its outcome, on any port. The number of frames enqueued to each old queue up to the drain point becomes the hold's fence for that queue. A multicast copy counts as a frame of its queue, and frames that waited on a hold count when they are appended. Each queue counts the frames that have left it for good, which are those that have ended on the wire (the MAC has taken their last beat, on either stream), those returned unsent and those flushed. A frame that is only selected, such as one waiting behind a pause, or that is started and not ended has not left. A queue's frames leave it in the order they were enqueued, so an old queue reaches its fence when every frame that was in it at the drain point has left for good. When every old queue has reached its fence, the hold is released. Its waiting frames are then appended in their order of arrival to their queues in one step, the unicast frames to the new queue and the copies of each member port to the queue of the class on that port, and later frames go to their queues directly. Each hold keeps the fences of its own commit, so a later commit whose holds fence the same queue neither moves nor delays the end of an earlier hold. Other flows in the old and new queues are never held.

The fences count the frames of every flow, so a hold stands as long as its old queues take to send what they held at the drain point. That time has no limit while an old queue is paused or the stream that carries its frames is not taken, and it reaches tens of thousands of cycles for a round-robin queue of an RU port that is sent more than its line rate. The hold is released at most 4 cycles after the later of the drain point and the cycle in which the last frame counted by its fences left for good. In each cycle after that in which no frame of its direction with cells in the buffer reaches its enqueue, wait or discard, the queue manager of the direction appends the waiting frames of one released hold, and that hold ends 2 cycles after its append. Until it ends, a hold refuses commits as listed under Commit checks. A commit is refused on account of a hold that stands from the write of COMMIT until CHECKING clears, and not on account of one that ended before the write. A hold that ends while CHECKING is set may refuse the commit or not.

Frames of a flow that miss the flow table wait on the hold of their PCP entry, and a new flow entry would take the later frames past them. A commit that stages a flow entry is therefore refused with HOLD_PENDING while a PCP entry of the same ingress port still has a hold from an earlier commit. In the same way, the frames of a removed flow entry wait on its hold for the PCP fallback, and a changed PCP entry would send the later frames to another destination past them. A commit that stages a PCP entry is therefore refused with HOLD_PENDING while a flow entry of the same ingress port still has a hold from an earlier commit, whatever the change that made that hold.

A hold compares frame epochs with its own in serial order on 16 bits, which holds for 32,768 epochs. A commit is therefore refused with BUSY while a hold stands whose epoch is 32,768 or more before EPOCH. COMMIT_STATUS.BUSY stays clear in that case, and software waits for the hold to end as it waits for a commit.

Enables and flushes
~~~~~~~~~~~~~~~~~~~

A disabled port drops new ingress frames of the new epoch at their first cell, holds its XOFF outputs low from the acceptance, finishes the frame in progress on each of its streams and then starts no frame. Its queues are flushed, and so is every frame that still reaches them. A disabled queue is flushed in the same way. The walker takes each flushed frame and copy in turn. A flushed copy returns its copy budget when the walker takes it, and the walker then counts each of its cells through a port of the read counts of its own, so the reads of other ports never delay that count. A cell is returned when its last copy has been read or flushed, so a cell that a copy on another member port still holds stays stored, and counted in MC_CELLS, until that copy is sent or flushed. A cell whose last copy the walker counts is returned within 8 cycles. The cells of a drain whose last copy is flushed are returned within 2 cycles per cell walked plus 100 cycles after the flush, to which are added the cycles in which the walker waits for a descriptor read behind the head refill of another queue (at most one per frame selected on another port).

The application of a commit that disables a port or queue waits until the flushed queues are empty and the walker has taken every flushed frame and copy, counted every cell of them and returned the cells that no other copy holds. For a disabled port it also waits, alongside that return, until no frame is open on either of its streams, which is when every cell of every frame started on the port has been read. It also waits until every hold that stands with a disabled queue among its new queues has ended, because the frames and copies parked on such a hold reach their queue only when it is appended, and are flushed then. A hold whose old queue is paused on another port can therefore delay the application for as long as it stands. The new queues of a multicast hold also include the queue of its class on each port that a later commit adds to its group, because the copies of later frames for that port wait on the hold too. The application does not wait for cells that copies on other ports still hold. For example, 16 frames of 10 cells each have copies queued on RU ports 0 and 1, port 1 is paused, and port 0 is drained. The commit is applied once the 16 copies of port 0 are flushed and their 160 cells counted, and the 160 cells stay stored until port 1 sends its copies or is drained in turn. After the wait on such a commit, QUEUE_DEPTH and QUEUE_FRAMES of the flushed queues read zero and COPY_USED of a disabled RU port reads zero. With no other traffic, and no copy of the flushed frames left on another port, FREE_CELLS reads 16,384.

Partition changes
~~~~~~~~~~~~~~~~~

Partition changes (POOL_SIZE, HEADROOM_REGION, RESV, QUEUE_MIN, PP_HEADROOM) take effect at acceptance and are then carved as occupancy allows. Each item has a target and a carved amount, and admission uses the smaller of the two. A shrink therefore takes effect for admission at once, while the carve is held until the cells charged to it fall to the new value. A growth is carved only as the pool has free shared space, so admission uses the carved amount until it reaches the target. A minimum or reservation moved to another pool has an effective size of zero until its carve has moved. PART_PENDING, RESV_PENDING and QMIN_PENDING show the changes not yet complete. The commit's application does not wait for carving, and even a growth into a pool with room is not usable at once, so software that sends traffic relying on a growth first reads the pending register until it is 0.

Requests that meet
------------------

Where two requests can meet on one address or resource, the outcome is as follows. Where the order is stated to be free, a model must accept either outcome.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Requests
     - Outcome
   * - Stage or abort while a commit is pending
     - Refused with stage error BUSY. Nothing changes.
   * - Abort with an empty staging log
     - Accepted, and nothing changes.
   * - Two commits back to back
     - The second is refused with BUSY unless the first has completed (COMMIT_STATUS.BUSY clear). An accepted second commit returns the next epoch.
   * - A commit accepted in the cycle a frame's first beat is accepted
     - The frame takes the old epoch. Frames whose first beat is accepted in a later cycle take the new one.
   * - A frame lookup and a staging write or replay on one bucket
     - They never meet, because a lookup reads the bank of its frame's epoch and staging and replay write the other bank.
   * - APB read of a counter in the cycle it increments
     - The read returns the value either before or after that increment, never a mix of the two. Which one is free.
   * - Two ports ending frames in the same cycle
     - Both frames are kept. Their order in a shared queue is free. Frames of one port keep their order.
   * - Two egress reads of one buffer bank in one cycle
     - The read for a lossless frame goes first, and a tie alternates between the directions. The other read is retried in the next cycle. Only the latency is visible, and it is within the residence-time budget.
   * - A flush and an enqueue on the same queue in one cycle
     - The flush takes every frame enqueued before that cycle. The frame enqueued in the same cycle stays queued, and is flushed by the next flush when the queue is still disabled.
   * - A partition change and an admission in the same cycle
     - The cell admitted in the commit's acceptance cycle is judged against the old partition, and later cells against the new targets and carves.
   * - A pause change in the middle of a frame
     - The frame on the wire is finished. A frame of that priority that is selected but not started waits while it is paused, and selected frames of the other priorities start past it.
   * - A PREEMPT write while a queue has frames selected, or started and not ended
     - Those frames are sent on the stream they were selected for. The queue moves to its new configured stream after the last of them has ended or been returned, and has no frame selected until then.
   * - Frames of both streams of a port whose first beats are taken in one cycle
     - Both frames are counted, each in the counters of its stream, and both are taken by the histogram.
   * - XOFF changing in the middle of an ingress frame
     - The frame continues to be received, and its cells are charged to the port-priority's headroom when its other budgets are full.
   * - An interrupt event in the cycle its status bit is cleared
     - The bit stays set.
   * - A cell freed in the cycle both writers take the last free cells
     - Both writes are granted, and the freed cell is available in the next cycle.
   * - CONFIG_CHANGE while a change or a restart of the port is pending
     - Refused with REFUSED_PENDING, which sets GATE_EVENTS.REFUSED. The pending change or restart goes on unchanged.
   * - A write to the administrative list of a port while its change is pending
     - Completes with PSLVERR and changes nothing. Reads of the list are carried out.
   * - CONFIG_CHANGE in the cycle of a time step
     - The request is checked as if the step had scheduled no restart. An accepted change takes the time of day of that cycle, after the step, as t0, and no restart is scheduled. After a refusal the step acts as in any other cycle.
   * - A write to RATE, ALLOWANCE, HOLD_ADVANCE or the port's WIRE_OVERHEAD, during a pass of the port or not
     - The write starts a pass over the port's lists, and the gate check uses the new value within 2,048 cycles of the write. Until that pass has finished the check never allows a start that both the old and the new values would refuse.
   * - A write to HOLD_BYTES or GATE_CTRL, during a pass of the port or not
     - The new value takes effect within 4 cycles of the write.
   * - GATE_CTRL.ENABLE cleared while a change is pending
     - The change is cancelled, and GATE_EVENTS.REFUSED is not set. CHANGE_STATUS.PENDING clears and CODE reads REFUSED_DISABLED.

.. include:: registers.rst
