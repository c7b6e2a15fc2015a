Registers
=========

The register port is a 32-bit APB4 slave on ``pclk_i``. Addresses are byte addresses on a 16-bit ``paddr_i``, and every register is one aligned 32-bit word. An address whose two low bits are not zero is unmapped. Reserved bits read as zero and ignore writes.

Access rules
------------

* An access to an address that is not listed below completes with PSLVERR and reads zero.
* A write to a read-only register completes with PSLVERR and changes nothing. A read of a write-only register returns zero without error.
* Any access while the core is in reset or before STATUS.INIT_DONE is set completes with PSLVERR and has no effect.
* A write to STAGE_CMD while STAGE_STATUS.BUSY is set, and a write to COMMIT or to a staged register while COMMIT_STATUS.CHECKING is set, complete with PSLVERR and have no effect.
* A write to a register of the administrative gate list of a port (marked *admin*) while CHANGE_STATUS.PENDING of that port is set completes with PSLVERR and has no effect. Reads of these registers are always carried out.
* PSTRB selects the bytes written in read-write registers and the bytes of IRQ_STATUS and GATE_EVENTS that a write clears. A write to a command register (STAGE_CMD, COMMIT, CONFIG_CHANGE), a watermark or a histogram bin acts whatever its strobes. PPROT is ignored.
* An access takes a few core and register clock cycles, because it crosses between the two clock domains. PREADY is held low until it completes, and accesses are carried out one at a time in the order they were issued.
* Counters are 64 bits wide and wrap. A read of the low word takes the whole counter in one core cycle, returns its low word and latches its high word. A read of the high word of any counter returns the latch, which is zero after a core reset. The latch is shared by all counters, so the low and high reads of one counter must be back to back.
* A counter or histogram bin read in the core cycle of an event returns the value before that event, and the next read includes it. A value is never a mix of the two.
* Registers marked *staged* hold a shadow value that takes effect only through a commit (see Reconfiguration). Reading them returns the shadow value.
* With MCAST_EN, SHAPER_EN, HIST_EN, PREEMPT_EN or GATE_EN at 0, the registers of that feature read as zero and ignore writes. These are MC_GROUP, MC_CELLS, the multicast copy registers, PP_COPIES, the four shaper registers of ports and queues, HIST_BIN_WIDTH, the histogram bins, the preemption registers and every offset of the gate window, listed or not. Whether a write to a read-only register of a removed feature completes with PSLVERR is free. It has no effect. A write to any other of these registers completes without error.

Global registers
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0000
     - ID
     - RO
     - 0x4C55_4254
     - Block identifier.
   * - 0x0004
     - VERSION
     - RO
     - 0x0001_0001
     - [31:16] MAJOR, [15:0] MINOR, the release of the block and of this register map. Release 1.0 read 0x0001_0000, and release 1.1, which adds frame preemption, reads 0x0001_0001.
   * - 0x0008
     - BUILD
     - RO
     - by build
     - [0] MCAST_EN, [1] SHAPER_EN, [2] HIST_EN, [3] PREEMPT_EN, [4] GATE_EN.
   * - 0x000C
     - STATUS
     - RO
     - 0x1
     - [0] INIT_DONE, [1] STAGE_BUSY, [2] COMMIT_BUSY, [3] PART_PENDING. INIT_DONE reads 1 whenever the register can be read.
   * - 0x0010
     - FREE_CELLS
     - RO
     - 16384
     - [14:0] cells on no list and in no frame.
   * - 0x0014
     - CHARGED_CELLS
     - RO
     - 0
     - [14:0] cells charged to a budget.
   * - 0x0018
     - CYCLE
     - RO
     - 0
     - [31:0] free-running core cycle counter, the time base of the timestamps.
   * - 0x001C
     - MC_CELLS
     - RO
     - 0
     - [14:0] cells of multicast frames charged to a budget. These cells count in no QUEUE_DEPTH.
   * - 0x0020
     - IRQ_STATUS
     - W1C
     - 0
     - [0] LOSSLESS_DROP (a lossless frame was dropped, or a lossless multicast copy was refused), [1] STAGE_ERROR (a staging command ended with an error), [2] COMMIT_ERROR (a commit was refused), [3] COMMIT_APPLIED (APPLIED_EPOCH advanced), [4] GATE_CHANGED, [5] GATE_REFUSED, [6] GATE_STEP, [7] GATE_OVERRUN. Bits 4 to 7 are set when an event sets the CHANGED, REFUSED, STEP or OVERRUN bit of GATE_EVENTS of any port. Writing one clears a bit. A bit set by an event in the cycle it is cleared stays set.
   * - 0x0024
     - IRQ_ENABLE
     - RW
     - 0
     - [7:0] enables of the IRQ_STATUS bits. ``irq_o`` is high while any enabled status bit is set. With GATE_EN at 0, bits 7 to 4 read as zero and ignore writes.
   * - 0x0030
     - FLOW_ETHERTYPE
     - RW
     - 0xAEFE
     - [15:0] EtherType that carries a flow identifier.
   * - 0x0034
     - LOSSLESS_CLASSES
     - RW
     - 0
     - [7:0] bit c set makes class c lossless.
   * - 0x0038
     - HIST_BIN_WIDTH
     - RW
     - 4
     - [15:0] width of a residence-time histogram bin in cycles. A width of 0 reads back as 0 and is taken as 1.

Staging and commit
------------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0100
     - STAGE_KEY
     - RW
     - 0
     - [19:16] ingress port, [15:0] flow identifier. For a PCP entry, [2:0] is the PCP and [15:3] must be zero.
   * - 0x0104
     - STAGE_DEST
     - RW
     - 0
     - [1:0] KIND (0 unicast queue, 1 multicast group, 2 drop), [14:8] DEST (queue 0 to 79, or group 0 to 63), [18:16] CLASS, [23:20] RGROUP, [31] REMOVE (flow entries only).
   * - 0x0108
     - STAGE_CMD
     - WO
     - 0
     - [1:0] 1 stage the flow entry, 2 stage the PCP entry, 3 abort all staged entries. The write starts the command.
   * - 0x010C
     - STAGE_STATUS
     - RO
     - 0
     - [0] BUSY, [7:4] ERROR of the last command (see Error codes), [13:8] LOG_COUNT (entries staged and not yet committed).
   * - 0x0110
     - COMMIT
     - WO
     - 0
     - [9:0] mask of the named ports. The write starts the commit checks.
   * - 0x0114
     - COMMIT_STATUS
     - RO
     - 0
     - [15:0] EPOCH returned by the last accepted commit, [19:16] ERROR of the last commit request, [22:20] OVER (what did not fit), [29:23] OVER_INDEX (the pool index for OVER_POOL, otherwise 0), [30] CHECKING (the result of the last request is not yet known), [31] BUSY (an accepted commit has not completed or has not been applied).
   * - 0x0118
     - EPOCH
     - RO
     - 0
     - [15:0] current epoch, latched by every frame at its first beat.
   * - 0x011C
     - APPLIED_EPOCH
     - RO
     - 0
     - [15:0] last epoch whose named ports have all crossed and whose flushes have returned their cells.
   * - 0x0120
     - PORT_ENABLE
     - RW staged
     - 0x3FF
     - [9:0] port p enabled.
   * - 0x0124
     - QUEUE_ENABLE0
     - RW staged
     - 0xFFFF_FFFF
     - [31:0] queues 0 to 31 enabled.
   * - 0x0128
     - QUEUE_ENABLE1
     - RW staged
     - 0xFFFF_FFFF
     - [31:0] queues 32 to 63 enabled.
   * - 0x012C
     - QUEUE_ENABLE2
     - RW staged
     - 0x0000_FFFF
     - [15:0] queues 64 to 79 enabled.
   * - 0x0140 + 4p
     - CROSS_TIME[p]
     - RO
     - 0xFFFF
     - [15:0] core cycles from the last accepted commit to the crossing of port p (p = 0 to 9), saturating at 0xFFFE. It reads 0xFFFF while port p has not crossed or was not named.

Partition
---------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0200 + 4k
     - POOL_SIZE[k]
     - RW staged
     - 16384, 0, 0, 0
     - [14:0] size of pool k (k = 0 to 3) in cells.
   * - 0x0210
     - HEADROOM_REGION
     - RW staged
     - 0
     - [14:0] size of the headroom region in cells.
   * - 0x0240 + 4g
     - RESV[g]
     - RW staged
     - 0
     - [14:0] reservation of group g (g = 0 to 15), [17:16] its pool.
   * - 0x0280 + 4k
     - POOL_USED[k]
     - RO
     - 0
     - [14:0] cells charged to pool k (minimums, reservations and shared space).
   * - 0x0290
     - HEADROOM_USED
     - RO
     - 0
     - [14:0] cells charged to headroom.
   * - 0x0294
     - PART_PENDING
     - RO
     - 0
     - [0] a partition change is not yet fully carved.
   * - 0x0298
     - RESV_PENDING
     - RO
     - 0
     - [15:0] group g reservation not yet at its target.
   * - 0x02A0 + 4i
     - QMIN_PENDING[i]
     - RO
     - 0
     - Queue minimum of queue 32i + b not yet at its target (i = 0 to 2).
   * - 0x02C0 + 4k
     - POOL_WATERMARK[k]
     - RW
     - 0
     - [14:0] highest POOL_USED[k] since the last write. A write clears it.

Multicast groups
----------------

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0300 + 4g
     - MC_GROUP[g]
     - RW staged
     - 0
     - [7:0] member radio-unit ports of group g (g = 0 to 63).

Multicast copies
----------------

RU port p (0 to 7) has a block of 32 bytes at 0x0400 + 0x20 p. The copy budgets are plain registers and take effect at once (see Copy budgets in the interface specification).

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - COPY_RESV
     - RW
     - 512
     - [10:0] copy reservation of the port's lossless copies, in copies.
   * - 0x04
     - COPY_HEADROOM
     - RW
     - 256
     - [10:0] copy headroom of the port's lossless copies, in copies. A lossless copy charged to it sets the copy state of its ingress port-priority.
   * - 0x08
     - COPY_LOSSY
     - RW
     - 256
     - [10:0] lossy copy threshold, in copies.
   * - 0x0C
     - COPY_USED
     - RO
     - 0
     - [10:0] copies held by the port (reservation, headroom and lossy), [26:16] of which charged to copy headroom.
   * - 0x10
     - COPY_LOSSY_USED
     - RO
     - 0
     - [10:0] lossy copies held by the port.
   * - 0x14
     - COPY_DROPS
     - RW
     - 0
     - [31:0] copies refused at the port since the last write, saturating at the maximum. A write of any value clears it, and a copy refused in the cycle of the clear counts after it.

Port registers
--------------

Port p (0 to 9) has a block of 64 bytes at 0x1000 + 0x40 p.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - PORT_CFG
     - RW
     - 0x0014_0004
     - [5:0] FLOW_OFFSET, [10:8] DEFAULT_PRIO, [23:16] WIRE_OVERHEAD in bytes.
   * - 0x04
     - PORT_SHAPER_RATE
     - RW
     - 0
     - [23:0] bytes per cycle with 16 fraction bits, 0 turns the shaper off.
   * - 0x08
     - PORT_SHAPER_BURST
     - RW
     - 16384
     - [19:0] bucket depth in bytes.
   * - 0x0C
     - PORT_XOFF
     - RO
     - 0
     - [7:0] XOFF output of the port.
   * - 0x10
     - RX_FRAMES
     - RO
     - 0
     - Counter: frames received, good or bad.
   * - 0x18
     - RX_BYTES
     - RO
     - 0
     - Counter: bytes of the frames received. An oversize frame counts 9,216 bytes.
   * - 0x20
     - RX_ERRORS
     - RO
     - 0
     - Counter: bad frames (tuser, tkeep, runt, oversize) and discarded fragments after a reset.
   * - 0x28
     - RX_DROPS
     - RO
     - 0
     - Counter: frames of the port dropped by admission or classification. Every bad frame is counted here as well as in RX_ERRORS. The fragment discarded after a core reset is not.
   * - 0x30
     - TX_FRAMES
     - RO
     - 0
     - Counter: frames sent on the express stream.
   * - 0x38
     - TX_BYTES
     - RO
     - 0
     - Counter: bytes sent on the express stream.

Preemption registers
--------------------

Port p (0 to 9) has a block of 32 bytes at 0x1800 + 0x20 p. PREEMPT is a plain register and takes effect at once, and a queue changes stream as described under Transmit streams in the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - PREEMPT
     - RW
     - 0
     - [7:0] MASK, bit c set makes priority c preemptable. [8] ACTIVE, preemption is in use on the port's link.
   * - 0x08
     - TXP_FRAMES
     - RO
     - 0
     - Counter: frames sent on the preemptable stream.
   * - 0x10
     - TXP_BYTES
     - RO
     - 0
     - Counter: bytes sent on the preemptable stream.

Queue registers
---------------

Queue q (0 to 79) has a block of 64 bytes at 0x2000 + 0x40 q.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - QUEUE_CFG
     - RW
     - 0x0000_0060
     - [0] STRICT, [7:4] ALPHA code a (alpha = 2^(a-6), codes 0 to 9). A code above 9 is stored as 9.
   * - 0x04
     - QUEUE_QUANTUM
     - RW
     - 2048
     - [15:0] deficit round-robin quantum in bytes.
   * - 0x08
     - QUEUE_SHAPER_RATE
     - RW
     - 0
     - [23:0] bytes per cycle with 16 fraction bits, 0 turns the shaper off.
   * - 0x0C
     - QUEUE_SHAPER_BURST
     - RW
     - 16384
     - [19:0] bucket depth in bytes.
   * - 0x10
     - QUEUE_MIN
     - RW staged
     - 0
     - [14:0] static minimum in cells, [17:16] pool of the queue.
   * - 0x14
     - QUEUE_DEPTH
     - RO
     - 0
     - [14:0] cells charged to the queue. Cells of multicast frames are not counted (see MC_CELLS).
   * - 0x18
     - QUEUE_FRAMES
     - RO
     - 0
     - [15:0] frames in the queue. A multicast copy counts as one frame in the queue of its member port.
   * - 0x1C
     - QUEUE_WATERMARK
     - RW
     - 0
     - [14:0] highest QUEUE_DEPTH since the last write. A write clears it.
   * - 0x20
     - ENQ_FRAMES
     - RO
     - 0
     - Counter: frames linked to the queue. A multicast copy counts in the queue of each member port.
   * - 0x28
     - DEQ_FRAMES
     - RO
     - 0
     - Counter: frames taken from the queue for sending, or removed by a flush. A multicast copy counts in the queue of its member port.
   * - 0x30
     - DROP_FRAMES
     - RO
     - 0
     - Counter: unicast frames dropped for lack of a budget, in the queue they were charged to. Frames dropped at classification and bad frames count only in RX_DROPS. A dropped multicast frame counts in no queue.
   * - 0x38
     - ENQ_BYTES
     - RO
     - 0
     - Counter: bytes of the frames enqueued whose outcome names the queue. A multicast frame counts once.

Port-priority registers
-----------------------

Ingress port-priority i = 8 p + c (port p, class c) has a block of 16 bytes at 0x4000 + 0x10 i.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x0
     - PP_HEADROOM
     - RW staged
     - 0
     - [14:0] headroom limit in cells.
   * - 0x4
     - PP_THRESH
     - RW
     - 0x0100_0200
     - [14:0] XOFF threshold, [30:16] XON threshold, in cells for the cell state and in copies for the copy state. Software keeps the XON threshold between 1 and the XOFF threshold.
   * - 0x8
     - PP_CELLS
     - RO
     - 0
     - [14:0] lossless cells charged to the port-priority, [30:16] of which charged to headroom.
   * - 0xC
     - PP_COPIES
     - RO
     - 0
     - [13:0] lossless multicast copies of the port-priority held on all RU ports, [29:16] of which charged to copy headroom. It reads zero for an RU port-priority.

Residence-time histogram
------------------------

Class c (0 to 7) has 16 bins at 0x5000 + 0x40 c + 4 b, read-write and zero after reset. Bin b counts the frames of the class whose residence time r satisfies b w <= r < (b + 1) w, with w = HIST_BIN_WIDTH, and bin 15 also counts every longer time. The residence time is the one reported at the first beat of the frame on egress, and frames of both streams are counted. Bins are 32-bit, saturate at the maximum and are cleared by a write of any value. A frame sent in the cycle of the clear counts after it.

Gate registers
--------------

Port p (0 to 9) has a block of 512 bytes at 0x6000 + 0x200 p, in the gate window from 0x6000 to 0x73FF. The gate registers are plain registers, and the timed changes of the lists are described under Time-aware gates in the interface specification. Registers marked *admin* hold the administrative list (see Gate control lists in the interface specification). ADMIN_BASE_LO and ADMIN_BASE_HI, OPER_BASE_LO and OPER_BASE_HI, and CHANGE_TIME_LO and CHANGE_TIME_HI each hold a 64-bit time in nanoseconds.

.. list-table::
   :header-rows: 1
   :widths: 10 22 8 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - GATE_CTRL
     - RW
     - 0x0000_FF00
     - [0] ENABLE, [15:8] ADMIN_GATES, the gate states while no list runs, bit g set opening the gate of priority g.
   * - 0x004
     - ADMIN_BASE_LO
     - RW admin
     - 0
     - [31:0] low word of the administrative base time.
   * - 0x008
     - ADMIN_BASE_HI
     - RW admin
     - 0
     - [31:0] high word of the administrative base time.
   * - 0x00C
     - ADMIN_CYCLE
     - RW admin
     - 0
     - [31:0] administrative cycle time in ns.
   * - 0x010
     - ADMIN_LENGTH
     - RW admin
     - 0
     - [5:0] administrative list length, stored as written.
   * - 0x014
     - CONFIG_CHANGE
     - WO
     - 0
     - [0] a write of 1 requests a change of the list. A write of 0 does nothing.
   * - 0x018
     - CHANGE_STATUS
     - RO
     - 0
     - [3:0] CODE, the outcome of the last change requested (see Error codes). [4] PENDING, an accepted change waits for its change time. [5] TIME_KNOWN, CHANGE_TIME holds the change time of the pending change or restart.
   * - 0x01C
     - OPER_STATE
     - RO
     - 0x00FF_0000
     - [4:0] ENTRY, the current entry of the operating list. [8] RUNNING, an operating list runs. [9] HOLD, the hold output. [10] STEP_PENDING, a restart after a time step is pending. [23:16] GATES, the gate states now as the gate check sees them.
   * - 0x020
     - OPER_BASE_LO
     - RO
     - 0
     - [31:0] low word of the base time of the operating list.
   * - 0x024
     - OPER_BASE_HI
     - RO
     - 0
     - [31:0] high word of the base time of the operating list.
   * - 0x028
     - OPER_CYCLE
     - RO
     - 0
     - [31:0] cycle time of the operating list in ns.
   * - 0x02C
     - OPER_LENGTH
     - RO
     - 0
     - [5:0] length of the operating list.
   * - 0x030
     - CHANGE_TIME_LO
     - RO
     - 0
     - [31:0] low word of the change time C of the pending change or restart, or of the last one that took effect.
   * - 0x034
     - CHANGE_TIME_HI
     - RO
     - 0
     - [31:0] high word of the change time.
   * - 0x038
     - HOLD_ADVANCE
     - RW
     - 0
     - [31:0] time in ns by which hold leads a set-and-hold entry.
   * - 0x03C
     - HOLD_BYTES
     - RW
     - 0
     - [13:0] bytes of a preemptable frame that must fit before a close under hold.
   * - 0x040
     - RATE
     - RW
     - by port
     - [15:0] transmit rate of the port in bytes per ns with 12 fraction bits, reset to 0x3200 on RU ports and 0xC800 on DU ports. A rate of 0 is taken as 1.
   * - 0x044
     - ALLOWANCE
     - RW
     - 0
     - [15:0] latency allowance of the MAC in bytes.
   * - 0x048
     - GATE_OVERRUNS
     - RW
     - 0
     - [31:0] frames started too long for any window of their gate. It wraps, and a write of any value clears it. A frame started in the cycle of the clear counts after it.
   * - 0x04C
     - SHORT_GATES
     - RO
     - 0
     - [7:0] bit g set when the longest open run of gate g in the operating list is shorter than the wire time at RATE of 9,216 + WIRE_OVERHEAD + ALLOWANCE bytes. It reads 0 while no list runs.
   * - 0x050
     - GATE_EVENTS
     - W1C
     - 0
     - [0] CHANGED (a change or a restart took effect), [1] REFUSED (a CONFIG_CHANGE was refused), [2] STEP (a time step was seen), [3] OVERRUN (a frame started too long for any window). Writing one clears a bit. A bit set by an event in the cycle it is cleared stays set.
   * - 0x100 + 8i
     - ENTRY_GATES[i]
     - RW admin
     - 0
     - [7:0] GATES, the gate states of administrative entry i (i = 0 to 31), [9:8] OP, its operation (see Gate control lists in the interface specification).
   * - 0x104 + 8i
     - ENTRY_INTERVAL[i]
     - RW admin
     - 0
     - [31:0] interval of administrative entry i in ns.

Error codes
-----------

STAGE_STATUS.ERROR gives the result of the last staging command.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - The command was carried out.
   * - 1
     - FULL
     - The bucket of the key and the overflow CAM are full.
   * - 2
     - LOG
     - The staging log holds 32 entries.
   * - 3
     - BUSY
     - A commit is being checked or has not completed. An abort is refused the same way.
   * - 4
     - ARG
     - The key or the destination is out of range.
   * - 5
     - ABSENT
     - A removal names a flow that is not in the table.

COMMIT_STATUS.ERROR gives the result of the last commit request. The checks are made in the order of the table, and the first that fails is reported.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - OK
     - The commit was accepted, and COMMIT_STATUS.EPOCH holds its epoch.
   * - 1
     - BUSY
     - The previous commit has not completed or has not been applied, or a remap hold 32,768 or more epochs old still stands.
   * - 7
     - STAGING
     - A staging command is running.
   * - 2
     - UNNAMED_PORT
     - A staged flow or PCP entry belongs to an ingress port outside the mask.
   * - 3
     - OVERCOMMIT
     - The staged partition does not fit. OVER and OVER_INDEX tell what failed.
   * - 4
     - REMAP_FULL
     - The remaps need more holds than are free in one direction (16 per direction).
   * - 5
     - HOLD_PENDING
     - A staged entry names a key that still has a hold from an earlier commit, a staged flow entry belongs to a port with a held PCP entry, or a staged PCP entry belongs to a port with a held flow entry.
   * - 6
     - (none)
     - Not used.

COMMIT_STATUS.OVER names the first budget that does not fit, with the pools checked in index order before the headroom region and the buffer.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Fails when
   * - 0
     - NONE
     - Everything fits.
   * - 1
     - POOL
     - For pool k (in OVER_INDEX), the minimums of the queues in pool k plus the reservations of the groups in pool k exceed POOL_SIZE[k].
   * - 2
     - HEADROOM
     - The headroom limits of all port-priorities exceed HEADROOM_REGION.
   * - 3
     - BUFFER
     - The four pool sizes plus HEADROOM_REGION exceed 16,384 cells.

CHANGE_STATUS.CODE gives the result of the last request for a change of the gate list of its port (see List changes in the interface specification for the order of the checks).

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Code
     - Name
     - Meaning
   * - 0
     - NONE
     - No change has been requested since the core reset.
   * - 1
     - PENDING
     - The change was accepted and waits for its change time.
   * - 2
     - DONE
     - The last accepted change has taken effect.
   * - 3
     - REFUSED_PENDING
     - A change or a restart after a time step was already pending.
   * - 4
     - REFUSED_LENGTH
     - ADMIN_LENGTH is out of range.
   * - 5
     - REFUSED_INTERVAL
     - An interval of the list is below the minimum.
   * - 6
     - REFUSED_CYCLE
     - ADMIN_CYCLE is below the minimum.
   * - 7
     - REFUSED_DISABLED
     - GATE_CTRL.ENABLE was clear, or was cleared while the change was pending.
