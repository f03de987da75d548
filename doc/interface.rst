Chindwin-NPU interface specification
====================================

Chindwin-NPU is a convolution accelerator with one clock and one reset. You program it through 32-bit registers on an AXI4-Lite slave and give it jobs, which are arrays of 64-byte descriptors in system memory. The block moves tensors between memory and its 768 KiB scratchpad over a 256-bit AXI4 master, computes convolution layers on the tensors in the scratchpad, and reports each job in a completion queue.

Clock and reset
---------------

``i_clk`` is the only clock (600 MHz in the reference flow). ``i_rst_n`` is a synchronous active-low reset for the whole block, sampled on the rising edge of ``i_clk``. There is one reset domain, so a reset always resets every unit, both bus ports and the scratchpad control state. As AXI requires, the interconnect and the memory behind the master port must be reset together with the block.

While ``i_rst_n`` is low:

* ``o_axil_awready``, ``o_axil_wready``, ``o_axil_arready``, ``o_axil_bvalid`` and ``o_axil_rvalid`` are low.
* ``o_axi_awvalid``, ``o_axi_wvalid`` and ``o_axi_arvalid`` are low.
* ``o_irq``, ``o_err_correctable`` and ``o_err_uncorrectable`` are low.

Every register returns to its reset value. An AXI4-Lite access in progress when reset is asserted gets no response. Queued jobs, completion records, fault records and counters are lost. The contents of the scratchpad are not kept: after reset the scratchpad runs an init sweep that writes zero, with a valid check code, into every word. The sweep takes 6,144 cycles. ``STATUS.INIT_DONE`` rises when it ends.

The register interface accepts transfers from the first cycle after reset. Jobs can be queued during the sweep and start when it has ended.

Ports
-----

The AXI4 master has no ``lock``, ``qos``, ``region`` or ``user`` signals.

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Width
     - Description
   * - ``i_clk``
     - in
     - 1
     - Clock
   * - ``i_rst_n``
     - in
     - 1
     - Synchronous reset, active low
   * - ``i_axil_awvalid``
     - in
     - 1
     - AXI4-Lite write address valid
   * - ``o_axil_awready``
     - out
     - 1
     - Write address ready
   * - ``i_axil_awaddr``
     - in
     - 12
     - Write byte offset
   * - ``i_axil_awprot``
     - in
     - 3
     - Ignored
   * - ``i_axil_wvalid``
     - in
     - 1
     - Write data valid
   * - ``o_axil_wready``
     - out
     - 1
     - Write data ready
   * - ``i_axil_wdata``
     - in
     - 32
     - Write data
   * - ``i_axil_wstrb``
     - in
     - 4
     - Write strobes
   * - ``o_axil_bvalid``
     - out
     - 1
     - Write response valid
   * - ``i_axil_bready``
     - in
     - 1
     - Write response ready
   * - ``o_axil_bresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``i_axil_arvalid``
     - in
     - 1
     - Read address valid
   * - ``o_axil_arready``
     - out
     - 1
     - Read address ready
   * - ``i_axil_araddr``
     - in
     - 12
     - Read byte offset
   * - ``i_axil_arprot``
     - in
     - 3
     - Ignored
   * - ``o_axil_rvalid``
     - out
     - 1
     - Read data valid
   * - ``i_axil_rready``
     - in
     - 1
     - Read data ready
   * - ``o_axil_rdata``
     - out
     - 32
     - Read data
   * - ``o_axil_rresp``
     - out
     - 2
     - OKAY or SLVERR
   * - ``o_axi_awvalid``
     - out
     - 1
     - AXI4 write address valid
   * - ``i_axi_awready``
     - in
     - 1
     - Write address ready
   * - ``o_axi_awid``
     - out
     - 4
     - Always 0
   * - ``o_axi_awaddr``
     - out
     - 40
     - Burst address, 32-byte aligned
   * - ``o_axi_awlen``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``o_axi_awsize``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``o_axi_awburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``o_axi_awcache``
     - out
     - 4
     - ``AXI_ATTR.AWCACHE``
   * - ``o_axi_awprot``
     - out
     - 3
     - ``AXI_ATTR.AWPROT``
   * - ``o_axi_wvalid``
     - out
     - 1
     - Write data valid
   * - ``i_axi_wready``
     - in
     - 1
     - Write data ready
   * - ``o_axi_wdata``
     - out
     - 256
     - Write data
   * - ``o_axi_wstrb``
     - out
     - 32
     - Write strobes
   * - ``o_axi_wlast``
     - out
     - 1
     - Last beat of a burst
   * - ``i_axi_bvalid``
     - in
     - 1
     - Write response valid
   * - ``o_axi_bready``
     - out
     - 1
     - Write response ready
   * - ``i_axi_bid``
     - in
     - 4
     - Must be 0
   * - ``i_axi_bresp``
     - in
     - 2
     - Write response
   * - ``o_axi_arvalid``
     - out
     - 1
     - AXI4 read address valid
   * - ``i_axi_arready``
     - in
     - 1
     - Read address ready
   * - ``o_axi_arid``
     - out
     - 4
     - Always 0
   * - ``o_axi_araddr``
     - out
     - 40
     - Burst address, 32-byte aligned
   * - ``o_axi_arlen``
     - out
     - 8
     - Beats minus one, 0 to 15
   * - ``o_axi_arsize``
     - out
     - 3
     - Always 5 (32 bytes)
   * - ``o_axi_arburst``
     - out
     - 2
     - Always 1 (INCR)
   * - ``o_axi_arcache``
     - out
     - 4
     - ``AXI_ATTR.ARCACHE``
   * - ``o_axi_arprot``
     - out
     - 3
     - ``AXI_ATTR.ARPROT``
   * - ``i_axi_rvalid``
     - in
     - 1
     - Read data valid
   * - ``o_axi_rready``
     - out
     - 1
     - Read data ready
   * - ``i_axi_rid``
     - in
     - 4
     - Must be 0
   * - ``i_axi_rdata``
     - in
     - 256
     - Read data
   * - ``i_axi_rresp``
     - in
     - 2
     - Read response
   * - ``i_axi_rlast``
     - in
     - 1
     - Last beat of a burst
   * - ``o_irq``
     - out
     - 1
     - Level interrupt, high while ``IRQ_STATUS & IRQ_ENABLE`` is not zero
   * - ``o_err_correctable``
     - out
     - 1
     - One-cycle pulse for corrected events (see "Interrupts and error outputs")
   * - ``o_err_uncorrectable``
     - out
     - 1
     - One-cycle pulse for uncorrectable events
   * - ``i_rad_alert``
     - in
     - 1
     - Radiation alert, an asynchronous level, synchronized inside by two flip-flops

AXI4 master
~~~~~~~~~~~

Every burst is an INCR burst of 32-byte beats, 1 to 16 beats long, and never crosses a 4 KiB boundary. Every transaction uses ID 0, so responses return in order. Descriptor reads and transfer reads share the read channel. At most 32 read bursts and 8 write bursts are outstanding. A write burst is issued only when all of its data is buffered, and its W beats follow in AW order.

Bytes outside the transfer in the first and last beats of a write have their strobes low. Read data outside the transfer is ignored.

A response other than OKAY on any R beat or B response ends the transfer with a bus error. The DMA then issues no further burst of the transfer, accepts every outstanding R beat and B response, and completes any write burst it has started with every strobe low. Descriptor reads of the same job can still follow the error, and every read is collected before the completion record is written. The job is aborted with status ``BUS_ERROR``, and the completion record gives the start address of the first failing burst. The response code itself is not recorded.

AXI4-Lite slave
~~~~~~~~~~~~~~~

Write address and write data are accepted independently, in any order. Address bits 1:0 are ignored. One write and one read are handled at a time. A write gets its B response after both its address and data have arrived. A write acts in the cycle after the one in which the last of its address and data is accepted, and "Where requests meet" refers to that cycle. A read gets its R response after its address. Reads and writes are independent: where both are accepted in the same cycle, the read returns the value held before that cycle's write.

An access to an unmapped offset returns SLVERR, and a read of one returns zero. A write to a read-only register is ignored and returns OKAY. On read-write registers the write strobes select the bytes written. A write to an action register (``JOB_PUSH``, ``CPL_POP``, ``FAULT_POP``, and the ``RESUME`` and ``FLUSH`` bits of ``CTRL``) acts if any strobe bit is set.

Build options
-------------

Four parameters of ``chw_top`` select what is built. ``CAPS`` reports them. The layout of tensors in the scratchpad, the arithmetic and the results are the same in every build.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Default
     - Effect
   * - ``N``
     - 4, 8, 16 or 32
     - 32
     - Array dimension. A PERF tile is N pixels by N channels, a DUAL tile N pixels by N/2 channels and a TRIPLE tile N/2 pixels by N/2 channels. The sizes below 32 are for reduced layout and gate-level builds, and need ``ENABLE_DEPTHWISE`` = 0.
   * - ``ENABLE_TRIPLE``
     - 0 or 1
     - 1
     - Builds the TRIPLE grouping and vote
   * - ``ENABLE_INT4``
     - 0 or 1
     - 1
     - Builds the INT4 operand path
   * - ``ENABLE_DEPTHWISE``
     - 0 or 1
     - 1
     - Builds the depthwise engine, which exists for N = 32 only. Elaboration stops with an error where it is set with a smaller N.

The rest of this document gives tile sizes for N = 32. Below 8 channels for INT8, and below 16 for INT4, a tile fills only part of a scratchpad word, and only the bytes of its own channels are written, as for any tile.

Registers
---------

Offsets are in bytes. Every register is 32 bits wide. Bits not listed read as zero and ignore writes.

.. list-table:: Register map
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x000
     - ``ID``
     - RO
     - 0x43485731
     - Block identifier
   * - 0x004
     - ``CAPS``
     - RO
     - build
     - Build options (fields below)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - Block control (fields below)
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - Block status (fields below)
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - Interrupt status (fields below)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Interrupt enable, with the bits of ``IRQ_STATUS``
   * - 0x020
     - ``JOB_ADDR_LO``
     - RW
     - 0
     - [31:0] descriptor address bits 31:0 of the next job pushed (bits 5:0 are ignored)
   * - 0x024
     - ``JOB_ADDR_HI``
     - RW
     - 0
     - [7:0] descriptor address bits 39:32
   * - 0x028
     - ``JOB_PUSH``
     - WO
     - 0
     - Pushes a job (fields below)
   * - 0x030
     - ``CPL_STATUS``
     - RO
     - 0
     - Oldest completion record (fields below)
   * - 0x034
     - ``CPL_INDEX``
     - RO
     - 0
     - [15:0] index in the job of the descriptor that ended it (the last descriptor where the status is ``OK``)
   * - 0x038
     - ``CPL_ADDR_LO``
     - RO
     - 0
     - [31:0] failing address bits 31:0
   * - 0x03C
     - ``CPL_ADDR_HI``
     - RO
     - 0
     - [7:0] failing address bits 39:32
   * - 0x040
     - ``CPL_POP``
     - WO
     - 0
     - A write removes the oldest completion record
   * - 0x050
     - ``MODE_FLOOR``
     - RW
     - 0
     - [1:0] lowest mode for every tile
   * - 0x054
     - ``ALERT_MODE``
     - RW
     - 2
     - [1:0] mode applied while the alert level is high
   * - 0x058
     - ``ALERT_HOLDOFF``
     - RW
     - 0x00010000
     - [31:0] cycles for which the alert level stays high after the synchronized alert falls
   * - 0x060
     - ``FAULT_INFO``
     - RO
     - 0
     - Oldest fault record (fields below)
   * - 0x064
     - ``FAULT_TILE``
     - RO
     - 0
     - Tile of the oldest fault record (fields below)
   * - 0x068
     - ``FAULT_POP``
     - WO
     - 0
     - A write removes the oldest fault record
   * - 0x06C
     - ``FAULT_PASS``
     - RO
     - 0
     - Self-test fields of the oldest fault record (fields below), zero in a record of a job tile and while the fault queue is empty
   * - 0x080
     - ``CNT_ECC_CORR``
     - RC
     - 0
     - Corrected scratchpad reads
   * - 0x084
     - ``CNT_ECC_UNCORR``
     - RC
     - 0
     - Uncorrectable scratchpad reads
   * - 0x088
     - ``CNT_MISMATCH``
     - RC
     - 0
     - Mismatching outputs reported in fault records, one plus the further count of each record, dropped records included
   * - 0x08C
     - ``CNT_VOTE_CORR``
     - RC
     - 0
     - Outputs corrected by a vote in TRIPLE tiles that are written
   * - 0x090
     - ``CNT_REPLAY``
     - RC
     - 0
     - Tile replays
   * - 0x094
     - ``CNT_ESCALATE``
     - RC
     - 0
     - Mode escalations
   * - 0x098
     - ``CNT_UNCORR_TILE``
     - RC
     - 0
     - Uncorrectable tiles
   * - 0x09C
     - ``CNT_SELFTEST_FAIL``
     - RC
     - 0
     - Failed self-test passes
   * - 0x0A0
     - ``CNT_QUEUE_REFUSED``
     - RC
     - 0
     - Refused job pushes
   * - 0x0A4
     - ``CNT_FAULT_DROPPED``
     - RC
     - 0
     - Fault records lost because the fault queue was full
   * - 0x0A8
     - ``CNT_REPAIR``
     - RC
     - 0
     - Repair map changes committed by a passing confirm pass
   * - 0x0AC
     - ``CNT_MAP_CORR``
     - RC
     - 0
     - Repair map copies corrected because they differed from the other three
   * - 0x0B0
     - ``ECC_ADDR``
     - RO
     - 0
     - Last corrected or uncorrectable scratchpad read (fields below)
   * - 0x0C0
     - ``AXI_ATTR``
     - RW
     - 0
     - Attributes of the AXI4 master (fields below)
   * - 0x0D0
     - ``PERF_JOB_CYCLES``
     - RO
     - 0
     - Cycles of the last completed job, from the cycle in which the DMA takes its first descriptor read request, ahead of the bus, to its completion record. Where its first descriptors were read ahead during a self-test pass, counting starts when the job is taken from the queue.
   * - 0x0D4
     - ``PERF_LAYER_CYCLES``
     - RO
     - 0
     - Cycles of the most recently started compute layer, from its start to its last output write. A layer that is still being written when the next layer starts is not measured.
   * - 0x0E0
     - ``SELFTEST_CTRL``
     - RW
     - 0
     - Self-test control (fields below)
   * - 0x0E4
     - ``SELFTEST_INTERVAL``
     - RW
     - 0x00100000
     - [31:0] cycles between periodic passes, 0 to request none (see "Array self-test")
   * - 0x0E8
     - ``SELFTEST_STATUS``
     - RO
     - 0
     - Outcome of the last pass (fields below)
   * - 0x0EC
     - ``SELFTEST_SIG``
     - RO
     - 0
     - Signature of the last pass, the XOR of its sub-pass signatures
   * - 0x0F0
     - ``SCRUB_INTERVAL``
     - RW
     - 0x00000400
     - [31:0] cycles between scrub steps while the synchronized alert is low, 0 to stop the scrub
   * - 0x0F4
     - ``SCRUB_INTERVAL_ALERT``
     - RW
     - 0x00000040
     - [31:0] cycles between scrub steps while the synchronized alert is high, 0 to stop the scrub
   * - 0x0F8
     - ``SCRUB_SWEEPS``
     - RO
     - 0
     - Completed sweeps over every scratchpad word, saturating
   * - 0x100
     - ``FAULT_WINDOW``
     - RW
     - 0x00010000
     - [31:0] length in cycles of the window in which mismatched tiles are counted
   * - 0x104
     - ``FAULT_THRESHOLD``
     - RW
     - 0x00000804
     - Thresholds of the rate level (fields below)
   * - 0x110
     - ``REPAIR_CTRL``
     - RW
     - 0
     - Spare-column repair control (fields below)
   * - 0x114
     - ``REPAIR_STATUS``
     - RO
     - 0
     - Spare-column repair status (fields below)
   * - 0x118
     - ``REPAIR_FAIL_MAP``
     - RO
     - 0
     - Failing physical pairs of the last pass that ended (fields below)
   * - 0x11C
     - ``REPAIR_LAST_FAIL``
     - RO
     - 0
     - ``FAULT_PASS`` fields of the last failed pass

Access types: RO is read-only, WO is write-only and reads as zero, RW is read-write, W1C clears each bit written as one, and RC is a saturating 32-bit counter that any write clears, whatever its strobes.

.. list-table:: Register fields
   :header-rows: 1

   * - Register
     - Bits
     - Field
     - Meaning
   * - ``CAPS``
     - [7:0]
     - ``N``
     - Array dimension (32 in the default build)
   * -
     - [8]
     -
     - TRIPLE built
   * -
     - [9]
     -
     - INT4 built
   * -
     - [10]
     -
     - Depthwise engine built
   * -
     - [11]
     -
     - Spare column pair built (always 1)
   * -
     - [19:16]
     -
     - Hold slots, the most tiles in flight at once (4)
   * -
     - [23:20]
     -
     - Job queue depth (8)
   * - ``CTRL``
     - [0]
     - ``ENABLE``
     - Lets the command processor take jobs
   * -
     - [1]
     - ``STOP``
     - Quiesces the bus (see "Stop and idle")
   * -
     - [2]
     - ``LAYER_REPLAY``
     - Restarts the issuing layer on a mode rise
   * -
     - [8]
     - ``RESUME``
     - Writing 1 leaves the halted state. Reads as 0.
   * -
     - [9]
     - ``FLUSH``
     - Writing 1 removes every queued job. Reads as 0.
   * - ``STATUS``
     - [0]
     - ``IDLE``
     - No AXI transaction outstanding, no descriptor read and no layer computing
   * -
     - [1]
     - ``HALTED``
     - Halted after an aborted job
   * -
     - [2]
     - ``INIT_DONE``
     - The scratchpad init sweep has ended
   * -
     - [3]
     - ``RAD_ALERT``
     - Synchronized radiation alert
   * -
     - [5:4]
     - ``EFF_MODE``
     - Effective mode, the highest of ``MODE_FLOOR``, the alert level, the rate level and the ``MIN_MODE`` and fault level of each layer in flight
   * -
     - [6]
     - ``BUSY``
     - A job is running
   * -
     - [11:8]
     -
     - Job queue level
   * -
     - [15:12]
     -
     - Completion queue level
   * -
     - [19:16]
     -
     - Fault queue level
   * -
     - [22:20]
     - ``MODE_STATE``
     - 0 RUN, 1 QUIESCE, 2 DRAIN, 3 REGROUP, 4 RESUME
   * -
     - [23]
     - ``SELFTEST_BUSY``
     - A self-test pass is requested or running
   * - ``IRQ_STATUS``
     - [0]
     - ``JOB_DONE``
     - A job completed with status ``OK``
   * -
     - [1]
     - ``JOB_ABORT``
     - A job completed with any other status
   * -
     - [2]
     - ``FAULT``
     - A fault record was written or dropped
   * -
     - [3]
     - ``ECC_CORR``
     - A corrected scratchpad read
   * -
     - [4]
     - ``ECC_UNCORR``
     - An uncorrectable scratchpad read
   * -
     - [5]
     - ``QUEUE_REFUSED``
     - A job push was refused
   * -
     - [6]
     - ``REPAIR_DONE``
     - A repair map change was committed
   * -
     - [7]
     - ``REPAIR_FAIL``
     - A confirm pass failed, a change was dropped, the map copies lost their agreement, or the trial part alone failed
   * - ``JOB_PUSH``
     - [15:0]
     -
     - Descriptor count
   * -
     - [23:16]
     -
     - Job id
   * - ``CPL_STATUS``
     - [3:0]
     -
     - Status (see "Completion status")
   * -
     - [23:16]
     -
     - Job id
   * -
     - [31]
     - ``VALID``
     - The completion queue holds a record
   * - ``FAULT_INFO``
     - [4:0]
     -
     - Tile-local row
   * -
     - [9:5]
     -
     - Tile-local column
   * -
     - [15:10]
     -
     - Further mismatches in the row
   * -
     - [17:16]
     -
     - Mode
   * -
     - [31]
     - ``VALID``
     - The fault queue holds a record
   * - ``FAULT_TILE``
     - [15:0]
     -
     - Tile sequence number
   * -
     - [31:16]
     -
     - Layer id
   * - ``FAULT_PASS``
     - [7:0]
     - ``LAST_JOB``
     - Id of the last job whose completion record was written before the failed pass started
   * -
     - [8]
     - ``LAST_JOB_VALID``
     - A completion record had been written since reset when the pass started
   * -
     - [20:16]
     - ``PAIR``
     - Diagnosed physical pair, the lowest failing pair of the regular part
   * -
     - [21]
     - ``PAIR_VALID``
     - The failed pass names a pair: its regular part, or a trial part judged as regular, failed in at least one pair (clear for a pass that failed by time-out or by a stray result)
   * - ``ECC_ADDR``
     - [16:0]
     -
     - Word address
   * -
     - [31]
     -
     - The read was uncorrectable
   * - ``AXI_ATTR``
     - [3:0]
     - ``ARCACHE``
     -
   * -
     - [7:4]
     - ``AWCACHE``
     -
   * -
     - [10:8]
     - ``ARPROT``
     -
   * -
     - [14:12]
     - ``AWPROT``
     -
   * - ``SELFTEST_CTRL``
     - [0]
     - ``START``
     - Writing 1 requests a pass. Reads as 0.
   * -
     - [1]
     - ``PERIODIC``
     - Requests passes every ``SELFTEST_INTERVAL`` cycles
   * - ``SELFTEST_STATUS``
     - [0]
     - ``DONE``
     - A pass has ended since reset
   * -
     - [1]
     - ``FAIL``
     - The last pass failed
   * -
     - [2]
     - ``RUNNING``
     - A pass is running
   * -
     - [3]
     - ``TIMEOUT``
     - The last pass ended by time-out
   * -
     - [6:4]
     - ``FAIL_SUBPASS``
     - First sub-pass of the last pass whose signature failed, else the sub-pass of its first tile without a result, 0 where it passed
   * -
     - [7]
     - ``ABANDONED``
     - The last pass was abandoned (see "Array self-test")
   * -
     - [15:8]
     -
     - Passes ended, abandoned passes not counted, saturating at 255
   * - ``FAULT_THRESHOLD``
     - [7:0]
     -
     - Mismatched tiles in one window that raise the rate level to DUAL, 0 to leave the step off
   * -
     - [15:8]
     -
     - Mismatched tiles in one window that raise the rate level to TRIPLE, 0 to leave the step off
   * - ``REPAIR_CTRL``
     - [0]
     - ``AUTO``
     - Makes a pending change after a failed pass (see "Spare-column repair")
   * -
     - [1]
     - ``MAP_SKIP``
     - The software map skips a pair. Stored, and taken only by a write with ``MAP_WRITE`` set.
   * -
     - [12:8]
     - ``MAP_PAIR``
     - Physical pair that the software map skips, 0 to N/2. A larger value is stored as written and is refused only together with ``MAP_SKIP`` and ``MAP_WRITE``.
   * -
     - [16]
     - ``MAP_WRITE``
     - Writing 1 makes the map of the same write a pending software change. Reads as 0. Where the write leaves bytes 0 or 1 unwritten, the map is taken from the stored fields of those bytes.
   * -
     - [17]
     - ``CLEAR``
     - Writing 1 clears ``FAILED``, ``SPARE_BAD`` and ``DROPPED`` of ``REPAIR_STATUS``. Reads as 0.
   * - ``REPAIR_STATUS``
     - [0]
     - ``IN_USE``
     - The committed map skips a pair
   * -
     - [2:1]
     - ``SOURCE``
     - Source of the committed map: 0 none, 1 automatic repair, 2 software
   * -
     - [3]
     - ``PENDING``
     - A change is pending
   * -
     - [4]
     - ``CONFIRMING``
     - A confirm pass is running
   * -
     - [5]
     - ``SPARE_BAD``
     - The trial part alone failed; no trial part and no automatic repair until ``CLEAR``
   * -
     - [6]
     - ``FAILED``
     - A confirm pass failed; no automatic repair until ``CLEAR``
   * -
     - [7]
     - ``DROPPED``
     - A change or the saved previous map was lost to a parity error
   * -
     - [12:8]
     - ``PAIR``
     - Physical pair skipped by the committed map
   * -
     - [13]
     - ``PENDING_SKIP``
     - The pending map skips a pair
   * -
     - [15:14]
     - ``PENDING_SOURCE``
     - Source of the pending change: 1 automatic repair, 2 software
   * -
     - [20:16]
     - ``PENDING_PAIR``
     - Physical pair skipped by the pending map
   * -
     - [28:24]
     - ``TRIAL_PAIR``
     - Pair skipped by the trial map of the last pass that ran a trial part
   * -
     - [29]
     - ``TRIAL_RAN``
     - The last pass that ended ran a trial part
   * -
     - [30]
     - ``MAP_ERROR``
     - The map copies lost their agreement, until the restore step has loaded the committed map
   * - ``REPAIR_FAIL_MAP``
     - [16:0]
     -
     - Bit q is set where physical pair q failed in the regular part of the last pass that ended (bits above N/2 read as zero)
   * -
     - [31]
     - ``TRIAL_FAIL``
     - The trial part of that pass failed

``MODE_FLOOR`` and ``ALERT_MODE`` hold 0 (PERF), 1 (DUAL) or 2 (TRIPLE). A written 3 is stored as 2. In a build without TRIPLE a written 2 or 3 is stored as 1, and ``ALERT_MODE`` resets to 1.

``ECC_ADDR`` is loaded by every corrected or uncorrectable read. Where several such reads meet in one cycle, it takes the word of the lowest bank among the uncorrectable client reads, else among the uncorrectable scrub reads, else among the corrected reads. It keeps its value in a cycle where corrected reads meet an out-of-range access and no uncorrectable read.

Jobs
----

A job is a contiguous array of 64-byte descriptors in memory, starting at a 64-byte aligned address. To queue one, write the address to ``JOB_ADDR_LO`` and ``JOB_ADDR_HI``, then write the descriptor count and a job id of your choice to ``JOB_PUSH``.

The job queue holds 8 jobs. A push is refused when the queue is full or the count is zero. A refused push returns SLVERR, sets ``IRQ_STATUS.QUEUE_REFUSED`` and increments ``CNT_QUEUE_REFUSED``, and the queue is unchanged. A push in the same cycle as the command processor takes a job from a full queue is accepted.

While ``CTRL.ENABLE`` is 1, ``CTRL.STOP`` is 0, ``STATUS.INIT_DONE`` is 1 and the block is not halted, the command processor takes the oldest job and runs its descriptors in order. Jobs run one at a time, in queue order. A transfer and a compute layer may run at the same time, unless the later descriptor has its wait flag set, in which case it starts only after every earlier descriptor of the job has finished. Two transfers never run at the same time. Two compute layers overlap as described in "Layer overlap" below. Descriptors are started in job order.

The command processor reads descriptors ahead, up to five that have not started, in bursts that never cross a 4 KiB boundary. While a self-test request or pass holds the oldest job back (see "Array self-test"), it can read up to the first five descriptors of that job ahead. Where such a read fails, the job is not aborted then. Its descriptors are read again once the job is taken, and the job aborts on that read if it fails again.

When every descriptor has finished, or the job is aborted, the command processor writes a completion record into the 8-entry completion queue and sets ``IRQ_STATUS.JOB_DONE`` (status OK) or ``IRQ_STATUS.JOB_ABORT`` (any other status). A job does not start while the completion queue is full. Read the oldest record from ``CPL_STATUS``, ``CPL_INDEX``, ``CPL_ADDR_LO`` and ``CPL_ADDR_HI``, then write ``CPL_POP``. A pop of an empty queue has no effect.

.. list-table:: Completion status
   :header-rows: 1

   * - Code
     - Name
     - Cause
   * - 0
     - ``OK``
     - Every descriptor finished
   * - 1
     - ``BUS_ERROR``
     - A response other than OKAY on a descriptor read or a transfer. The failing address is the start address of the failing burst. For a descriptor read, the index is that of the first descriptor whose data came back with the error.
   * - 2
     - ``POISON``
     - An uncorrectable scratchpad word was read by a compute layer or by a store. The failing address is the scratchpad byte address of the word, a multiple of 8.
   * - 3
     - ``DESC_ERROR``
     - A descriptor failed validation. The failing address is the descriptor's address.
   * - 4
     - ``MISMATCH``
     - A tile mismatched three times
   * - 5
     - ``SELFTEST``
     - Reserved. A failed self-test pass aborts no job (see "Array self-test").
   * - 6
     - ``RANGE_ERROR``
     - A scratchpad access beyond the 768 KiB. The failing address is the scratchpad byte address of the first word found out of range, a multiple of 8 (the lowest bank where several are found in one cycle).
   * - 7
     - ``MAP_ERROR``
     - The repair map copies of the PE array disagreed while the job ran (see "Spare-column repair"). The failing address is zero. The index is that of the oldest layer in flight, else of the running transfer, else of the last descriptor started.

Where several abort causes are found in one cycle, the status is taken from the first of these: a failed transfer (``BUS_ERROR``, or ``POISON`` for a store), a poisoned read by a compute layer, a range error, a third failed attempt of a tile (``MISMATCH``), a map error (``MAP_ERROR``), a failed descriptor read and a descriptor error.

An aborted job ends cleanly: no further descriptor starts, a transfer in progress runs to its end (or, where the transfer itself failed, ends as described for bus errors), descriptor reads of the job can still be issued and every read is collected, and tiles already issued finish or are discarded. Scratchpad and memory contents written by an aborted job are undefined. The block then halts (``STATUS.HALTED``) and starts no job until you write ``CTRL.RESUME``, which lets the queue continue with the next job. ``CTRL.FLUSH`` removes every job that has not started, without completion records. Both may be written at any time. Resume on a block that is not halted has no effect.

Layer overlap
~~~~~~~~~~~~~

A compute layer (``CONV`` or ``DWCONV``) starts issuing tiles as soon as the previous compute layer of the same job has issued its last tile, so the array and the depthwise engine stay busy across the boundary. At most two compute layers are in flight: the retiring layer, whose last tiles are still being computed, checked or written, and the issuing layer. A third compute layer starts only once the retiring layer has been written completely. Layers of different jobs never overlap, because a job's completion record is written only after every one of its layers has been written.

A layer may read the outputs of the previous layer without ``WAIT``. Before a tile of the issuing layer is issued, the block compares the scratchpad bytes that the tile reads with the bytes that the retiring layer has still to write, and holds the tile until those writes are done. The weights and the parameter table of the issuing layer are compared with the whole output tensor of the retiring layer when the issuing layer starts. Where they meet, the issuing layer waits until the retiring layer has been written. A layer with ``RES_EN`` set always waits so, whatever its residual address, because that address is held in its parameter table. The comparison is conservative, so a tile can wait where no byte is shared, but a tile never reads a byte before the retiring layer has written it. A padding position reads no byte, so the bytes a tile reads start no lower than ``IN_BASE``, and a padded layer whose input lies directly above the retiring layer's output does not wait for it. A ``DWCONV`` tile is compared by the input rows and columns of its 3x3 windows, and its pending writes are its own output pixels, so a depthwise layer and the layer after it overlap like two convolutions. Because tiles walk channel bands in the outer loop, the first tiles of a layer that reads its predecessor's outputs usually read rows that were written long before and do not wait. A layer whose predecessor has fewer pixel blocks than tiles in flight waits for part of it.

A layer must not overwrite the inputs, weights or parameters of the layer before it while that layer can still read them. Set ``WAIT`` on such a layer. ``WAIT`` keeps its meaning for every descriptor: the layer starts only after every earlier descriptor of the job has finished, so it never overlaps the previous layer.

Every tile of the retiring layer is issued, checked and written before any tile of the issuing layer. Outputs are written in that order, and fault records come in tile order across the two layers, each naming the layer id of its own tile. The rules of replay, escalation and abort follow the layer of the failing tile:

* A mismatch in a tile of the retiring layer replays that tile and every tile issued after it, the issuing layer's tiles included, which are computed again from its first tile.
* An escalation raises the mode of the failing tile's layer. The fault level lasts until that layer has been written. A layer that started while it was set keeps the tile mode it started with or was raised to.
* A third failed attempt aborts the job with ``MISMATCH``, and ``CPL_INDEX`` gives the descriptor index of the failing tile's layer. Any other abort (bus error, poison, descriptor error, range error) cancels both layers.
* A ``POISON`` abort by a compute layer gives in ``CPL_INDEX`` the descriptor index of the layer whose read found the uncorrectable word. Where reads of both layers are found poisoned in the same cycle, it gives the older layer. A ``RANGE_ERROR`` abort while a compute layer is in flight gives the oldest layer in flight, even where a transfer made the access.
* With ``CTRL.LAYER_REPLAY`` set, a mode rise restarts the issuing layer from its first tile in the new mode. The retiring layer is not restarted and finishes in its own mode.

A layer's outputs are complete when the completion record of its job is written. Where the issuing layer starts with a different tile mode from the retiring layer's last tile, the mode change sequence of "Mode changes" runs between them, so each tile is still computed in one mode.

Stop and idle
~~~~~~~~~~~~~

Clearing ``CTRL.ENABLE`` lets the running job finish and starts no further job. Setting ``CTRL.STOP`` quiesces the bus: the DMA issues no new burst, every burst already started completes and every outstanding response is collected. No new descriptor starts. A compute layer in progress runs to its end, since it does not use the bus. ``STATUS.IDLE`` is 1 when no AXI transaction is outstanding, no descriptor is being read and no layer is computing. A self-test pass uses no bus and is no layer, so it does not hold ``IDLE`` at 0, and ``STOP`` does not hold back a pass. A burst can still be presented in the cycle after the write of ``STOP`` acts. With ``STOP`` set, a descriptor read or a burst that the block has not yet issued on the bus is not outstanding, so it does not hold ``IDLE`` at 0. It is issued once ``STOP`` is cleared. Once ``IDLE`` reads 1 with ``STOP`` set, the block can be reset without leaving a partial transaction on the bus. Clearing ``STOP`` lets the interrupted work continue. ``STATUS.BUSY`` is 1 while a job is running.

Interrupts and error outputs
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each ``IRQ_STATUS`` bit is set by its event and cleared by writing one to it. Where an event and a clearing write meet in one cycle, the bit stays set. ``o_irq`` is registered and follows ``IRQ_STATUS & IRQ_ENABLE`` one cycle later.

``o_err_correctable`` pulses for a corrected scratchpad read, a written TRIPLE tile whose vote corrected outputs, a corrected repair map copy, a committed repair map and a failed trial part. ``o_err_uncorrectable`` pulses for an uncorrectable scratchpad read, an uncorrectable tile, a failed self-test pass, a rise of the map error and a repair change dropped to a parity error (see "Spare-column repair"). Each pulse lasts one cycle, the cycle in which the event's counter first shows it. Events that meet in one cycle give one pulse, and the counters count each of them. The corrected outputs of one tile are reported in one cycle.

Fault records
~~~~~~~~~~~~~

Every mismatched tile produces one fault record, for the lowest row of the tile that holds a mismatching output. The record holds the tile's mode, layer id and tile sequence number, the tile-local row and column of the first mismatching output in that row, and the count of further mismatching outputs in that row (saturating at 63). A corruption that spans several rows, such as a column of outputs, is therefore reported by its first row alone. A tile that mismatched because its operands failed a parity check has no mismatching output, and its record gives row, column and count zero. Records go into an 8-entry fault queue and set ``IRQ_STATUS.FAULT``. When the queue is full a new record is dropped and counted in ``CNT_FAULT_DROPPED``, and it still sets ``IRQ_STATUS.FAULT`` and counts in ``CNT_MISMATCH``. Tiles of a self-test pass produce no record of this kind.

Descriptors
-----------

A descriptor is 16 little-endian 32-bit words. Word 0 is common to every kind.

.. list-table:: Word 0
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [3:0]
     - ``OPCODE``
     - 1 ``LOAD`` (memory to scratchpad), 2 ``STORE`` (scratchpad to memory), 3 ``CONV``, 4 ``DWCONV``
   * - [4]
     - ``WAIT``
     - Start only after every earlier descriptor of the job has finished
   * - [6:5]
     - ``MIN_MODE``
     - Lowest mode for the layer (compute only)
   * - [7]
     - ``INT4``
     - Operands are INT4 (``CONV`` only)
   * - [31:16]
     - ``LAYER_ID``
     - Layer id, reported in fault records

Transfer descriptor
~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 1
     - [31:0]
     - ``MEM_ADDR``
     - Memory byte address, bits 31:0
   * - 2
     - [7:0]
     - ``MEM_ADDR``
     - Bits 39:32
   * - 3
     - [19:0]
     - ``SPAD_ADDR``
     - Scratchpad byte address
   * - 4
     - [19:0]
     - ``RUN_BYTES``
     - Bytes in one run
   * - 5
     - [15:0]
     - ``COUNT1``
     - Runs in the inner dimension
   * - 5
     - [31:16]
     - ``COUNT2``
     - Runs in the outer dimension
   * - 6
     - [31:0]
     - ``MEM_STRIDE1``
     - Memory bytes between runs of the inner dimension
   * - 7
     - [31:0]
     - ``MEM_STRIDE2``
     - Memory bytes between runs of the outer dimension
   * - 8
     - [19:0]
     - ``SPAD_STRIDE1``
     - Scratchpad bytes between runs of the inner dimension
   * - 9
     - [19:0]
     - ``SPAD_STRIDE2``
     - Scratchpad bytes between runs of the outer dimension

Run (i1, i2), for i2 in 0 to ``COUNT2``-1 (outer) and i1 in 0 to ``COUNT1``-1 (inner), moves ``RUN_BYTES`` bytes between memory address ``MEM_ADDR + i1 * MEM_STRIDE1 + i2 * MEM_STRIDE2`` (modulo 2^40) and scratchpad address ``SPAD_ADDR + i1 * SPAD_STRIDE1 + i2 * SPAD_STRIDE2`` (modulo 2^20). Any byte alignment is allowed on either side. Bytes outside the runs are not changed on the destination side. Where the destination ranges of two runs overlap, the result in the overlap is undefined. ``RUN_BYTES``, ``COUNT1`` and ``COUNT2`` of zero are descriptor errors. Words 10 to 15 are reserved.

Compute descriptor
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Word
     - Bits
     - Field
     - Meaning
   * - 1
     - [19:0]
     - ``IN_BASE``
     - Scratchpad byte address of input pixel (0, 0)
   * - 2
     - [9:0]
     - ``IN_H``
     - Input rows
   * - 2
     - [25:16]
     - ``IN_W``
     - Input columns
   * - 3
     - [19:0]
     - ``IN_ROW_PITCH``
     - Bytes between input rows
   * - 4
     - [15:0]
     - ``IN_PITCH``
     - Bytes between input pixels
   * - 4
     - [27:16]
     - ``C_IN``
     - Input channels
   * - 5
     - [2:0]
     - ``KH``
     - Kernel rows
   * - 5
     - [5:3]
     - ``KW``
     - Kernel columns
   * - 5
     - [6]
     - ``STRIDE2``
     - Stride 2
   * - 5
     - [9:8]
     - ``PAD_TOP``
     - Padding rows above
   * - 5
     - [11:10]
     - ``PAD_BOTTOM``
     - Padding rows below
   * - 5
     - [13:12]
     - ``PAD_LEFT``
     - Padding columns on the left
   * - 5
     - [15:14]
     - ``PAD_RIGHT``
     - Padding columns on the right
   * - 5
     - [23:16]
     - ``PAD_VALUE``
     - Value read at padding positions
   * - 6
     - [9:0]
     - ``OUT_H``
     - Output rows
   * - 6
     - [25:16]
     - ``OUT_W``
     - Output columns
   * - 7
     - [11:0]
     - ``C_OUT``
     - Output channels
   * - 8
     - [19:0]
     - ``WGT_BASE``
     - Scratchpad byte address of weight vector 0
   * - 9
     - [19:0]
     - ``WGT_PITCH``
     - Bytes between the weight vectors of two output channels
   * - 10
     - [19:0]
     - ``OUT_BASE``
     - Scratchpad byte address of output pixel (0, 0)
   * - 11
     - [15:0]
     - ``OUT_PITCH``
     - Bytes between output pixels
   * - 12
     - [19:0]
     - ``OUT_ROW_PITCH``
     - Bytes between output rows
   * - 13
     - [19:0]
     - ``PARAM_BASE``
     - Scratchpad byte address of the parameter table
   * - 14
     - [7:0]
     - ``OUT_ZP``
     - Output zero point, signed
   * - 14
     - [15:8]
     - ``CLAMP_LO``
     - Lower output bound, signed
   * - 14
     - [23:16]
     - ``CLAMP_HI``
     - Upper output bound, signed
   * - 14
     - [25:24]
     - ``OUT_FMT``
     - 0 INT8, 1 INT4, 2 INT32
   * - 14
     - [27:26]
     - ``POOL``
     - 0 none, 1 max, 2 average
   * - 14
     - [28]
     - ``POOL3``
     - 3x3 pooling window, else 2x2
   * - 14
     - [29]
     - ``POOL_STRIDE2``
     - Pooling stride 2, else 1
   * - 14
     - [30]
     - ``RES_EN``
     - Residual add

The stride is 2 when ``STRIDE2`` is set and 1 otherwise. ``OUT_H`` must equal floor((``IN_H`` + ``PAD_TOP`` + ``PAD_BOTTOM`` - ``KH``) / stride) + 1, and ``OUT_W`` likewise. Word 15 is reserved.

A ``DWCONV`` descriptor uses the same layout with ``KH`` = ``KW`` = 3, ``C_OUT`` = ``C_IN``, at most 256 input columns and INT8 operands. Weight vector j then holds the 9 weights of channel j.

Validation
~~~~~~~~~~

The command processor checks each descriptor before it starts, and a failure aborts the job with ``DESC_ERROR``. A descriptor fails when:

* ``OPCODE`` is not 1 to 4, or ``MIN_MODE`` is 3
* ``INT4`` is set on a compute descriptor in a build without INT4, or the opcode is ``DWCONV`` in a build without the depthwise engine
* a transfer has ``RUN_BYTES``, ``COUNT1`` or ``COUNT2`` of zero
* a compute layer has ``KH`` or ``KW`` outside 1 to 7, ``IN_H``, ``IN_W``, ``C_IN``, ``C_OUT``, ``OUT_H`` or ``OUT_W`` of zero, ``IN_H + PAD_TOP + PAD_BOTTOM < KH`` (or the same for the width), or ``OUT_H`` or ``OUT_W`` different from the formula above
* ``IN_BASE``, ``IN_PITCH``, ``IN_ROW_PITCH``, ``WGT_BASE``, ``WGT_PITCH``, ``OUT_BASE``, ``OUT_PITCH``, ``OUT_ROW_PITCH`` or ``PARAM_BASE`` is not a multiple of 8
* ``OUT_FMT`` is 3 or ``POOL`` is 3, or ``OUT_FMT`` is INT32 with pooling or with ``RES_EN``
* pooling is set and ``OUT_H`` or ``OUT_W`` is smaller than the pool size, or ``OUT_W`` is above 256
* a ``DWCONV`` has a kernel other than 3x3, ``INT4`` set, ``C_OUT`` different from ``C_IN``, or ``IN_W`` above 256

In a build without TRIPLE, a ``MIN_MODE`` of 2 is taken as DUAL. A build without INT4 refuses INT4 operands only: it writes the INT4 output format like any other build. Reserved bits, and the ``INT4`` bit of a transfer, are ignored. The following are not checked, and their result is undefined: ``CLAMP_LO`` above ``CLAMP_HI``, an ``IN_PITCH`` or ``OUT_PITCH`` smaller than the bytes of one pixel, and a layer whose output overlaps its input, weights, parameters or residual.

Scratchpad
----------

The scratchpad holds 786,432 bytes at byte addresses 0x00000 to 0xBFFFF. A compute layer or transfer that touches a byte address at or above 0xC0000 is aborted with ``RANGE_ERROR``. A transfer or compute layer finishes only once the range checks of all its scratchpad accesses have reported, so the abort names the descriptor that made the access (the oldest layer in flight where a compute layer is in flight, as "Layer overlap" states), no later descriptor of the job starts, and the job's completion record follows every check. Reads are corrected for single-bit errors. A read that finds an uncorrectable word, by a compute layer or by a store, aborts the job with ``POISON``.

A write that covers only some bytes of a 64-bit word reads the word, merges the written bytes and writes the word back with a fresh check code. Its read is reported like any client read (see "Scrub" for the counters, interrupts, error outputs and ``ECC_ADDR``). Where it finds an uncorrectable word, the written word keeps the poison encoding, so it still reads as uncorrectable, and the write aborts no job.

Tensor layout
~~~~~~~~~~~~~

Tensors are stored channel-last (HWC). Input pixel (y, x) starts at ``IN_BASE + y * IN_ROW_PITCH + x * IN_PITCH``, and channel c is byte c of the pixel for INT8. For INT4, channel c is in byte c/2, in the low nibble for even c and the high nibble for odd c, as ml-dtypes packs it. Values are signed two's complement. ``IN_PITCH`` must cover the pixel's bytes.

Weight vector j (output channel j) starts at ``WGT_BASE + j * WGT_PITCH``. It is a byte string in (kh, kw, c) order. For INT8 each kernel position holds ``C_IN`` bytes. For INT4 each kernel position holds ceil(``C_IN``/2) bytes, packed as above, and with an odd ``C_IN`` the high nibble of each position's last byte is ignored. The same holds for the last byte of each INT4 input pixel. Weights have no zero point.

Output pixel (oy, ox) starts at ``OUT_BASE + oy * OUT_ROW_PITCH + ox * OUT_PITCH``. Channel c is byte c (INT8), the nibble of byte c/2 as above (INT4), or bytes 4c to 4c+3, little endian (INT32). Only the bytes holding the layer's channels are written, and the rest of the pixel's words are unchanged. With INT4 and an odd ``C_OUT`` the high nibble of the last byte is written as zero. With pooling, pooled pixel (py, px) is written at the same formula with (py, px) in place of (oy, ox).

Parameter table
~~~~~~~~~~~~~~~

The parameter table starts at ``PARAM_BASE`` with a 32-byte header, followed by one 16-byte entry per output channel, entry j at ``PARAM_BASE + 32 + 16 * j``. Fields are little endian.

.. list-table::
   :header-rows: 1

   * - Byte offset
     - Field
   * - header 0 to 3
     - ``RES_MULT``, signed 32-bit
   * - header 4
     - ``RES_SHIFT`` [5:0]
   * - header 5
     - ``RES_ZP``, signed 8-bit
   * - header 8 to 11
     - ``RES_BASE`` [19:0]
   * - header 12 to 13
     - ``RES_PITCH``, bytes between residual pixels
   * - header 16 to 19
     - ``RES_ROW_PITCH`` [19:0]
   * - entry 0 to 3
     - ``BIAS``, signed 32-bit
   * - entry 4 to 7
     - ``MULT``, signed 32-bit
   * - entry 8
     - ``SHIFT`` [5:0]

The header is read only when ``RES_EN`` is set. ``RES_BASE``, ``RES_PITCH`` and ``RES_ROW_PITCH`` must be multiples of 8, and their low three bits are ignored. The residual tensor is INT8, channel-last, ``OUT_H`` by ``OUT_W`` pixels of ``C_OUT`` channels, with pixel (oy, ox) at ``RES_BASE + oy * RES_ROW_PITCH + ox * RES_PITCH``. It is added before pooling.

Scrub
~~~~~

The scratchpad scrubs its words in the background, so that a single-bit upset is removed before a second upset in the same word makes it uncorrectable. The scrub reads a word, corrects it and writes it back, and it runs on all 16 banks at once.

A sweep is 6,144 steps. Step r scrubs the 16 words at word addresses 16r to 16r + 15, which are row r of every bank. The interval I is ``SCRUB_INTERVAL``, or ``SCRUB_INTERVAL_ALERT`` while the synchronized alert is high (the hold-off does not apply), and it counts cycles between the starts of two steps. A step starts once I cycles have passed since the previous step started and every bank has taken its scrub access of the previous step. The first step after reset starts I + 1 cycles after ``STATUS.INIT_DONE`` rises. While the banks keep up, which takes an I of at least 4 because a scrub access holds its bank for 4 cycles, a sweep takes 6,144 x I cycles (98,304 x I / 16). At the reset value of 1,024 that is 6,291,456 cycles, about 10.5 ms at 600 MHz. ``SCRUB_SWEEPS`` counts each sweep whose last step has ended, and the next sweep starts at step 0 without a pause.

A scrub access is a locked read-correct-write. The bank grants no other access from the scrub's read until its write, so no client access to the word falls between them, and a client write is never undone by a scrub. The scrub writes a word back only when its read found an error:

.. list-table::
   :header-rows: 1

   * - Word read by the scrub
     - Write-back
     - Reported
   * - Clean
     - None
     - Nothing
   * - Single-bit error
     - The corrected data with a fresh check code
     - As a corrected read
   * - Uncorrectable
     - The poison encoding, as for a partial write over an uncorrectable word, so the word keeps reading as uncorrectable
     - As an uncorrectable read

A scrub read is reported like a client read. A corrected one increments ``CNT_ECC_CORR``, sets ``IRQ_STATUS.ECC_CORR``, pulses ``o_err_correctable`` and loads ``ECC_ADDR``. An uncorrectable one increments ``CNT_ECC_UNCORR``, sets ``IRQ_STATUS.ECC_UNCORR``, pulses ``o_err_uncorrectable`` and loads ``ECC_ADDR`` with bit 31 set. A scrub read never aborts a job. Only a read of the poisoned word by a compute layer or a store does. Note that an error in the scratchpad can therefore be found by the scrub before any client reads it, and the counters and ``ECC_ADDR`` then show the scrub's read as well.

A client read that is corrected queues its word for an early scrub. Each bank has a queue of 2 words. A queued word is scrubbed ahead of the sweep, but a bank never takes two queued words in a row while a sweep step waits in it. A word that is already queued, or whose scrub is waiting for the bank, is not queued again. A corrected read that finds its bank's queue full is not queued. Its word is corrected again, and counted again, on every later read until the sweep reaches it. Partial writes are not queued, since they write a fresh check code themselves.

Scrub accesses have the lowest priority, below every client lane, but they are never starved. A scrub access that has waited 16 cycles for its bank makes the bank refuse every lane until the scrub is granted. A scrub access is therefore granted at most 19 cycles after it is requested, and a step's last access at most 42 cycles after the step starts. The next step then starts at most max(I, 43) cycles after it, and a sweep ends at most 6,144 x max(I, 43) cycles after its first step starts, whatever the client traffic.

.. list-table::
   :header-rows: 1

   * - Quantity
     - Value
   * - Words per step
     - 16, one row of every bank
   * - Steps per sweep
     - 6,144
   * - Wait before a scrub access takes its bank
     - 16 cycles
   * - Longest wait of a scrub access
     - 19 cycles
   * - Longest step, from its start to the earliest start of the next
     - 43 cycles
   * - Longest sweep
     - 6,144 x max(I, 43) cycles
   * - Queue of corrected-read words
     - 2 words per bank

An interval of 0 stops the scrub. No step starts and no scrub access is requested, although an access already requested is still granted. Queued words stay queued. A nonzero interval lets the scrub continue from the step where it stopped. A change of the interval applies to the step being timed, so the next step starts when the cycles since the last step start reach the new value.

A reset ends the sweep and empties the queues, and a sweep cut short by a reset is not counted. After the init sweep, which writes every word anyway, the scrub starts again at step 0.

Arithmetic
----------

For output pixel (oy, ox) and channel j, the accumulator is

  acc = sum over kh, kw, c of a(oy * s + kh - ``PAD_TOP``, ox * s + kw - ``PAD_LEFT``, c) * w_j(kh, kw, c)

where s is the stride, a position outside the input reads the pad value, and the sum wraps modulo 2^32 as a signed 32-bit value. The pad value is ``PAD_VALUE`` as a signed byte for INT8, and ``PAD_VALUE[3:0]`` as a signed nibble for every INT4 element. Channels of the INT4 padding beyond an odd ``C_IN`` contribute nothing.

Post-processing then computes, per channel, with every step in signed arithmetic:

#. s = sat32(acc + ``BIAS``). The INT32 format writes s and stops here.
#. p = s * ``MULT``, exact in 64 bits.
#. q = sat32(rshift(p, ``SHIFT``)).
#. v = sat32(q + ``OUT_ZP``).
#. With ``RES_EN``: v = sat32(v + sat32(rshift((r - ``RES_ZP``) * ``RES_MULT``, ``RES_SHIFT``))), where r is the residual byte of the same pixel and channel.
#. v = min(max(v, ``CLAMP_LO``), ``CLAMP_HI``). ReLU and ReLU6 are expressed through the bounds.
#. The INT8 format saturates v to -128 to 127, and the INT4 format to -8 to 7.

rshift(x, n) is x for n = 0, and otherwise x / 2^n rounded to the nearest integer with halves rounded away from zero. sat32 saturates to the signed 32-bit range.

A ``DWCONV`` layer computes each output channel from its own input channel, as ONNX ``ConvInteger`` with ``group`` equal to the channel count does:

  acc = sum over kh, kw of a(oy * s + kh - ``PAD_TOP``, ox * s + kw - ``PAD_LEFT``, j) * w_j(kh, kw)

The 9 weights of channel j are bytes 0 to 8 of its weight vector at ``WGT_BASE + j * WGT_PITCH``, in (kh, kw) order, so that byte kh * 3 + kw holds w_j(kh, kw). Post-processing, pooling, residual add and the output formats apply to a ``DWCONV`` layer as to a ``CONV`` layer.

Pooling takes full windows only, over the final values of one channel, with window size 2 or 3 and stride 1 or 2. The pooled height is floor((``OUT_H`` - size) / pool stride) + 1, and likewise the width. Max pooling takes the largest value. Average pooling divides the window sum by 4 or 9 and rounds to the nearest integer with halves away from zero.

Modes
-----

Every tile runs in one of three modes. PERF computes a tile of 32 output pixels by 32 output channels with one copy of each output. DUAL computes 32 pixels by 16 channels with two copies of each output and compares them. TRIPLE computes 16 pixels by 16 channels with three copies and takes a bitwise majority vote. A ``CONV`` tile accumulates K operands per output, where K is ``KH`` x ``KW`` x ``C_IN`` for INT8 and ``KH`` x ``KW`` x ceil(``C_IN`` / 2) for INT4, and it is fed for max(K, 32) cycles. The mode of each tile is the highest of the descriptor's ``MIN_MODE``, ``MODE_FLOOR``, the alert level, the fault level and the rate level (see "Fault-rate level"), which a pending repair change raises to TRIPLE (see "Spare-column repair"). The alert level is ``ALERT_MODE`` while the synchronized alert is high, and for ``ALERT_HOLDOFF`` cycles after it falls. Results are the same in every mode. The mode is visible in ``STATUS.EFF_MODE`` and in fault records.

A rise of the mode is taken at the next tile boundary of the running layer, through the mode change sequence described in "Mode changes" below. Tiles already fed finish, are checked and are written in their own mode, and the rest of the layer is tiled in the new geometry. A fall is taken only when a layer starts with no other layer in flight. A layer that starts while the layer before it is still in flight (see "Layer overlap") never takes a lower tile mode than the one in use, so that a replay that reaches back into the older layer never runs in a lower mode. In a chain of overlapped layers a fall therefore waits for the first layer that starts with nothing in flight, such as a layer with ``WAIT`` or the first layer of the next job. Where ``CTRL.LAYER_REPLAY`` is set when the mode change leaves DRAIN, the layer instead starts again from its first tile in the new mode, so its outputs are written once more. Such a layer must not run in place.

A ``DWCONV`` layer has its own tile geometry: a tile is a run of up to 32 output pixels of one output row for 32 channels in PERF, 32 pixels for 16 channels in DUAL, and 16 pixels for 8 channels in TRIPLE. Bands of channels are taken in order, and each band's pixels in raster order.

Replay and escalation
~~~~~~~~~~~~~~~~~~~~~

A DUAL tile whose copies differ, a TRIPLE tile whose three copies all differ, and a tile of any mode whose operands failed a parity check are mismatched. A mismatched tile is not written. Each mismatch produces a fault record. The tile and every tile issued after it are computed again, and the outcome depends on the failed attempts at the tile's position. The position is the pixels and channels of the failing tile, and its count lasts until every one of its outputs has passed the check, also where the replays cover it with narrower tiles. The block counts one position at a time, so a failure outside the counted position starts a new count at one.

.. list-table::
   :header-rows: 1

   * - Failed attempts
     - Outcome
   * - 1
     - The tile is replayed in the same mode, and ``CNT_REPLAY`` counts it.
   * - 2
     - The fault level rises one mode above the tile's mode (PERF to DUAL, DUAL to TRIPLE) until the layer ends, the tile is replayed in it, and ``CNT_REPLAY`` and ``CNT_ESCALATE`` count it. A TRIPLE tile is replayed in TRIPLE and no escalation is counted, and so is a DUAL tile in a build without TRIPLE.
   * - 3
     - The tile is uncorrectable. ``CNT_UNCORR_TILE`` counts it, ``o_err_uncorrectable`` pulses, and the job aborts with status ``MISMATCH`` and a failing address of zero.

A TRIPLE output where one copy differs is corrected by the vote, and the tile is written. The corrected outputs of a written tile are counted in ``CNT_VOTE_CORR`` and reported on ``o_err_correctable``. Corrections in a tile that mismatches elsewhere are not counted, since that tile is not written.

Only the outputs that a tile writes take part in the compare and the vote. These are its pixels below the tile's pixel count and its channels below the tile's channel count. The last tile of a band can have fewer pixels than the mode's tile height, and the last band of a layer fewer channels than its width. The copies of the outputs beyond these counts are computed as well, but a difference between them is not a mismatch, causes no replay and no fault record, and is not counted in ``CNT_VOTE_CORR`` or ``CNT_MISMATCH``. The row and column of a fault record therefore always name an output of the tile.

Mode changes
~~~~~~~~~~~~

The command processor changes the mode of a running layer through five states, which you can read in ``STATUS.MODE_STATE``. A layer runs in RUN. When the effective mode rises above the mode of the layer's tiles, the block stops issuing tiles, lets the operands of the tiles already issued leave the feeders, switches the routing and the tile geometry while the feeders are empty, and then issues tiles in the new mode.

.. list-table::
   :header-rows: 1

   * - ``MODE_STATE``
     - State
     - What the block does
     - Left
   * - 0
     - RUN
     - Issues tiles in the layer's tile mode
     - On a rise of the effective mode above the tile mode while a layer runs
   * - 1
     - QUIESCE
     - Issues no new tile. A tile handed over in the cycle before is the last tile of the old mode.
     - After one cycle, to DRAIN
   * - 2
     - DRAIN
     - Issues no new tile and feeds the tiles already issued to their end
     - When no operand of an issued tile is left in the feeders and skew lines, to REGROUP
   * - 3
     - REGROUP
     - Takes the highest effective mode as the new tile mode, clears every skew register and chain lane, and re-tiles the rest of the layer from the first tile not yet issued. With ``CTRL.LAYER_REPLAY`` set, where the mode rose for a layer in flight, it restarts the issuing layer instead from its first tile in the new mode (see below).
     - After one cycle, to RESUME
   * - 4
     - RESUME
     - Lets tile issue start again. The first tile issued from here on is in the new mode.
     - After one cycle, to RUN, or to QUIESCE where the effective mode has risen again

The tiles of the old mode that are already in the array finish, are checked in their own mode and are written. DRAIN waits for the tile being fed when the rise is taken, and for at most one further tile that the feeder took within the last 32 operands of it. Both are fed in the old mode. ``MODE_FLOOR``, ``ALERT_MODE`` and a rise of the alert all take this path. From a rise of ``i_rad_alert`` to the first tile issued in TRIPLE takes at most one tile time plus 100 cycles, where a tile time is the layer's own tile length, max(K, 32) cycles plus its feed bubbles. Where post-processing paces tile issue (``INT32`` output), a tile time is the layer's steady issue interval. This includes a layer whose first tiles wait for issue credits that a paced layer before it still holds, whose tile time is then that paced interval. The bound holds while a job runs or waits: inside a layer, between layers, and during a self-test pass. An alert that rises after a layer's last tile has been issued is taken by the next layer, which starts overlapped with it in the new mode.

In a ``DWCONV`` layer a tile is issued when it takes its issue credit, before its operands are fetched, and up to two issued tiles can wait fetched or be fetched while a third streams. In the first cycle of QUIESCE the depthwise engine cancels the tiles that have not started to stream. They never reach the drain checker, and they are issued again after RESUME in the new mode. DRAIN therefore waits only for the streaming tile: the rest of its stream steps (at most 34 cycles), 5 cycles through the lane pipeline and 40 cycles until its last result has left the engine, at most 80 cycles in all. The bound of one tile time plus 100 cycles from the alert to the first tile issued in TRIPLE holds for a ``DWCONV`` layer, where a tile time is the engine's steady issue interval of 32 cycles. The tiles cancelled in QUIESCE can be the last tiles of a ``DWCONV`` layer behind which a layer waits to start in a higher mode. REGROUP then still takes the waiting layer's mode, the cancelled tiles are issued again in that mode, and the waiting layer starts in RUN once they have been issued.

``CTRL.LAYER_REPLAY`` is sampled in the last cycle of DRAIN. With it set, REGROUP restarts the issuing layer only where the mode rose for the layers in flight. That is the case where, in any cycle from the cycle in which RUN or RESUME is left to the last cycle of DRAIN, the highest of ``MODE_FLOOR``, the alert level, the rate level, and the ``MIN_MODE``, fault level and escalation of each layer in flight is above the tile mode. A sequence that is entered only because a waiting layer asks to start in a higher mode restarts nothing. The issuing layer is the newest layer in flight, which is the layer before the waiting one while that has not started. Where DRAIN ends with the waiting layer's request still present, the waiting layer starts at the end of DRAIN, with or without a restart cause, as described above.

Behind a ``DWCONV`` layer A whose queued last tiles (one or two) were cancelled in QUIESCE, a waiting layer B that asks for a higher mode gives the following tiles. A tile counts as issued at its credit take, so a cancelled tile is counted in the old mode as well.

.. list-table::
   :header-rows: 1

   * - Mode rise
     - Tiles of A
     - Tiles of B
   * - Only B's request
     - A's tiles up to QUIESCE in the old mode, of which the last one or two are cancelled. Then, in the new mode, exactly the tiles that cover the cancelled tiles' outputs: a cancelled tile of P pixels and C channels becomes ceil(P / 16) x ceil(C / 8) tiles in TRIPLE and ceil(C / 16) tiles in DUAL. Every output of A is written once. This is the outcome with ``LAYER_REPLAY`` clear.
     - Every tile of B once, in B's start mode, once A's last tile has been issued again
   * - A cause for the layers in flight as well (alert, ``MODE_FLOOR``, rate level, escalation)
     - A's tiles up to QUIESCE in the old mode, of which the last one or two are cancelled. Then every tile of A again from its first tile in the new mode: OUT_H x ceil(OUT_W / 16) x ceil(C_OUT / 8) tiles in TRIPLE and OUT_H x ceil(OUT_W / 32) x ceil(C_OUT / 16) tiles in DUAL. The outputs of the tiles that streamed before the restart are written once more.
     - Every tile of B once, after every tile of A's restarted execution, in B's start mode

A restart of a ``DWCONV`` layer that is the issuing layer behind a ``CONV`` layer, or that runs alone, follows the second row for A. Its tiles cancelled in QUIESCE and those not yet issued are then all covered by the restarted execution.

An escalation after a second failed attempt stops tile issue in the cycle in which the failure is reported, together with the replay. The replay of the failing tile and every tile after it are then issued in the escalated mode only, after the mode change sequence. No tile of the failing position is issued in the old mode after the escalation.

A fall of the effective mode never enters this sequence. It is taken by the next layer that starts with no other layer in flight, which begins in RUN with the tile mode set from its ``MIN_MODE``, ``MODE_FLOOR``, the alert level and the rate level at that moment. A layer starts with a fault level of PERF.

.. list-table:: Events that meet a mode change
   :header-rows: 1

   * - Event
     - Outcome
   * - A further rise in QUIESCE or DRAIN, for example DUAL and then TRIPLE in quick succession
     - One mode change to the highest effective mode seen in the last cycle of DRAIN. No tile is issued in the intermediate mode.
   * - A further rise seen in REGROUP
     - REGROUP completes with the mode it took. RESUME then keeps tile issue stopped and goes to QUIESCE, and a second mode change follows. No tile is issued in the intermediate mode.
   * - A further rise seen in RESUME
     - Taken like a rise in RUN. RESUME goes to QUIESCE, and a tile handed over in the RESUME cycle is in the mode of the first change.
   * - An escalation in RUN
     - Tile issue stops in the cycle of the escalation and the replay starts from the failing tile with a new epoch. Where the escalated mode is above the tile mode, the mode change sequence follows at once. Otherwise issue goes on in the next cycle in the tile mode.
   * - An escalation in QUIESCE or DRAIN
     - The replay starts from the failing tile with a new epoch, and the escalated mode joins the mode that REGROUP takes
   * - An escalation in REGROUP
     - The replay starts from the failing tile in the mode that this REGROUP took. Where the escalated mode is higher, RESUME keeps tile issue stopped and a second mode change follows, so the replay is issued in the escalated mode only.
   * - An escalation in RESUME
     - Tile issue stops in that cycle and RESUME goes to QUIESCE
   * - A replay without escalation in QUIESCE, DRAIN or REGROUP
     - The replay starts from the failing tile with a new epoch. Its tiles are issued after RESUME in the new mode.
   * - The layer's last tile issued in the cycle before QUIESCE
     - The sequence runs to its end with nothing left to re-tile, and the layer finishes in the old mode. A replay of one of its tiles after RESUME runs in the new mode.
   * - The layer ends in QUIESCE, DRAIN, REGROUP or RESUME
     - The state returns to RUN in the next cycle. The rise applies to the next layer if the effective mode is still high when it starts.
   * - A job abort (bus error, poison, uncorrectable tile, descriptor error) in QUIESCE, DRAIN or REGROUP
     - The layer is aborted as in any other state. The state is RUN from the cycle in which the abort reaches the compute units, and no REGROUP follows, even where the feeders became empty in the cycle of the abort. The job ends with the status of the abort.
   * - A rise while no layer runs
     - No mode change sequence. ``STATUS.EFF_MODE`` shows the rise, and the next layer starts in the new mode.
   * - A reset in any state
     - The state returns to RUN, tile issue is no longer stopped, and every unit is reset as described in "Clock and reset".

Safety unit
-----------

Array self-test
~~~~~~~~~~~~~~~

The block can test its PE array and its drain checker between jobs. A self-test pass drives fixed patterns into the array in every mode and, where the INT4 path is built, in both operand formats, including copies that are made to differ on purpose so that the compare and the vote see mismatches and minorities. Once in every pass it also clears the array and the checker with a tile in flight, and the tiles after the clear must come out as if nothing had been in flight. It compacts the checked results into one signature per sub-pass, one for the trial part (see "Spare-column repair") and one for each column pair, and compares each with a constant computed by the reference model. A pass uses neither the scratchpad nor the bus, and it takes at most 4,096 cycles from the cycle in which it takes the array to the cycle in which it hands it back. The microarchitecture document gives the patterns, the clear step and the signatures in its section "Array self-test".

Write 1 to ``SELFTEST_CTRL.START`` to request a pass. With ``SELFTEST_CTRL.PERIODIC`` set and ``SELFTEST_INTERVAL`` not 0, a pass is also requested once ``SELFTEST_INTERVAL`` cycles have passed with no pass requested or running. The count starts again at the end of every pass and when ``PERIODIC`` changes from 0 to 1, and it is held at zero while ``PERIODIC`` is 0. A write of ``START`` while a pass is requested or running has no effect. Passes run whether ``CTRL.ENABLE`` is set or not, and also while the block is halted.

How a request meets jobs depends on the alert level, which is high while the synchronized alert is high and for ``ALERT_HOLDOFF`` cycles after it falls (``STATUS.RAD_ALERT`` shows the synchronized alert only).

* With the alert level low, a requested pass starts once no job is running and the compute units are empty. From the cycle after the write of ``START``, or after the periodic request, until the pass has ended, the command processor takes no job from the queue, so jobs already queued and jobs pushed in the meantime wait in the queue. A job taken in or before the cycle of the request runs first, and the pass starts after its completion record.
* With the alert level high, a request never holds a job back. A requested pass starts only in a cycle in which no job is queued, no job is running and the compute units are empty.

A pass starts in the cycle in which it takes the array, and it runs from the next cycle to the cycle in which its result is recorded. A running pass is abandoned in a cycle in which the alert level rises, or in which the job queue holds a job while the alert level is high, unless that cycle is the last of the pass. A rise in the start cycle does not abandon the pass, which then runs under the high level until the job queue holds a job. A pass is also abandoned where the safety unit's pass-active register or the command processor's grant (see "Array test controls" below) is found low while it runs, since either means that an upset took the array from the pass. An abandon empties the PE array (its operand flags and the valid bits of its product stages and shadow registers, as "Array test controls" below says) and the drain checker in the third cycle after the cause, and the array is handed back to jobs within 16 cycles of the cause. The command processor takes no job from the queue until then. An abandoned pass is neither passed nor failed. It pulses no error output, writes no fault record, counts nothing and leaves ``MODE_FLOOR`` and ``SELFTEST_SIG`` unchanged. ``SELFTEST_STATUS`` shows it with ``ABANDONED`` set and ``FAIL``, ``TIMEOUT`` and ``FAIL_SUBPASS`` clear, and ``DONE`` and the pass count keep their values. The next pass that runs to its end clears ``ABANDONED``. The abandoned pass stays requested and starts again once the alert level has fallen, under the rules for a low level. Meanwhile the periodic timer is held, and a write of ``START`` has no effect.

``STATUS.SELFTEST_BUSY`` is 1 from the request to the end of the pass, and from an abandon until the pass that replaces it has ended. ``SELFTEST_STATUS`` and ``SELFTEST_SIG`` are updated when a pass ends, and ``SELFTEST_STATUS`` also when a pass is abandoned.

A pass fails when its regular part fails (see "Spare-column repair"): when any sub-pass signature or pair result differs from its constant, when the drain checker returns a result that belongs to no tile of the pass, or when the pass has not finished its tiles 3,968 cycles after it started (``SELFTEST_STATUS.TIMEOUT``). A failed pass:

* pulses ``o_err_uncorrectable`` once
* writes a fault record with layer id 0xFFFF, the mode of the sub-pass that ``FAIL_SUBPASS`` names, the tile sequence number of that sub-pass's first tile (16 times the sub-pass number), and row, column and count zero
* increments ``CNT_SELFTEST_FAIL`` (not ``CNT_MISMATCH``) and sets ``IRQ_STATUS.FAULT``
* sets ``MODE_FLOOR`` to TRIPLE (DUAL in a build without TRIPLE)

Jobs continue after a failed pass, in the raised floor mode, until you write ``MODE_FLOOR`` again. A failed pass aborts no job.

.. list-table:: Sub-passes, as reported in ``SELFTEST_STATUS.FAIL_SUBPASS``
   :header-rows: 1

   * - Sub-pass
     - Mode
     - Copies
   * - 0
     - PERF
     - One copy
   * - 1
     - DUAL
     - Equal
   * - 2
     - DUAL
     - Different
   * - 3
     - TRIPLE
     - Equal
   * - 4
     - TRIPLE
     - One copy different
   * - 5
     - TRIPLE
     - All different

A build without TRIPLE runs sub-passes 0 to 2 only.

The PE array carries two controls for the self-test, and they are low outside a pass:

.. list-table:: Array test controls
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``i_test`` (``chw_pe``)
     - High from the first tile of sub-pass 1 to the end of a pass, and low in sub-pass 0 and in the clear step. Each PE then folds the first product of a tile into the upper half of its first sum: with p the first product as a 16-bit two's complement value and s its sign extension to 32 bits, the first sum is s XOR {p[7:0], p[15:8], 16'h0000} instead of s. This drives accumulator bits 16 to 31 both ways within a 32-operand tile. With ``i_test`` low a tile starts from its first product alone, so a test input stuck high changes the tiles of sub-pass 0.
   * - ``i_clear`` (``chw_pe``)
     - A one-cycle pulse in the clear step of every pass and on an abandon. It clears, in every PE, the operand flags in flight, the product stage flags and the valid bit of the shadow and drain register, so no operand or result in flight reaches a later tile. The accumulator and shadow data are left as they are, because every tile starts from its first operand and a drained value counts only with its valid bit.

The preload, the clear and the steering of the chain lanes and of the drain checker to the self-test act only while two registers agree: the safety unit's pass-active register and the command processor's grant of the array to the self-test. The command processor grants the array only while no job runs, and takes no job from the queue while the grant is set. An upset of either register alone during a job therefore changes nothing that the job computes, and an upset of either during a pass sends none of the pass's results to the job path. The microarchitecture document names both registers in its section "Safety unit".

Spare-column repair
~~~~~~~~~~~~~~~~~~~

The PE array is built with N + 2 physical columns: column pairs 0 to N/2 - 1 in their usual place and a spare pair, physical pair N/2, at the right edge. A column pair q is physical columns 2q and 2q + 1. The repair map names at most one physical pair to skip. With the map in use, logical pair p (the columns 2p and 2p + 1 that every mode, tile and result refers to) is computed on physical pair p where p is below the skipped pair, and on physical pair p + 1 otherwise. Without a map, logical pair p is physical pair p and the spare computes nothing. Results, tile counts and timing are the same under every map, so the map is invisible to jobs. The depthwise engine has no spare lanes.

The committed map is the map that jobs run under. It is held, with parity, in the safety unit, and the array holds the map it computes with in its own copies (see "Map copies" below). A map changes only between jobs, with no job running and the array, the drain checker and post-processing empty, so no tile is computed under two maps. A change, automatic or written by you, first becomes pending. A pending change raises the rate level to TRIPLE (DUAL in a build without TRIPLE), so it takes effect on tiles like a rise of the rate level (see "Modes"), and is then tried by a confirm pass. A confirm pass is a self-test pass that runs under the pending map and is scheduled like any requested pass (see "Array self-test"): with the alert level low it starts at the next point with no job running, and jobs queued meanwhile wait for it; with the alert level high it waits for a cycle with no job queued or running. The pending map is loaded into the array when the confirm pass takes the array.

* If the confirm pass passes, the map is committed and stays in use. ``CNT_REPAIR`` counts it, ``IRQ_STATUS.REPAIR_DONE`` is set and ``o_err_correctable`` pulses once. Where the change was made automatically after a failed pass, ``MODE_FLOOR`` returns to the value it had before that pass raised it, unless you wrote ``MODE_FLOOR`` after that pass, up to and including the cycle of the commit. The value returned is the one held in the cycle in which the failed pass was reported, and a write in that same cycle is lost to the failed pass.
* If the confirm pass fails, the committed map is loaded again before the array is handed back, and the failure is reported like any failed pass (below). ``REPAIR_STATUS.FAILED`` is set and ``IRQ_STATUS.REPAIR_FAIL`` is set. No automatic repair is tried again until you write ``REPAIR_CTRL.CLEAR``. A software change is dropped in the same way.
* If the confirm pass is abandoned, the committed map is loaded again before the array is handed back, and the change stays pending. The pass runs again under the rules for an abandoned pass, once the alert level has fallen.

Every pass ends, whether it passes, fails, times out or is abandoned, by loading the committed map into the array's copies before the array is handed back. Where that load cannot be made because the command processor's grant was lost, the safety unit asks for the array again at once, as for a pass with the alert level low but whatever the alert level, loads the committed map in the first cycle of the new grant and hands the array back. Where the grant was already lost when an abandon cleared the array, the clear did not reach the PEs and the drain checker, so they are cleared again in the new grant before the map is loaded, and the array is handed back within 16 cycles of the new grant. No job starts between the two. The same short restore step follows a map error (see "Map copies").

Reset clears the committed map, the pending change and every repair status bit, and the array computes without a map from the first cycle after reset.

Diagnosis. Every pass that runs to its end judges each physical pair. Each sub-pass gives a result for every logical pair, which is assigned to the physical pair that computed it under the map of that sub-pass. A physical pair fails where any of its results in the pass differs from the reference. A pass that times out or meets a stray result has not compared all of its results, so it names no failing pair. ``REPAIR_FAIL_MAP`` shows the failing physical pairs of the last pass that ended, and ``FAULT_PASS.PAIR`` in the fault record of a failed pass gives the diagnosed pair, the lowest failing physical pair. A single faulty register fails its own pair and, where it is an activation register, the pairs to its right on its chain, so the lowest failing pair holds the fault.

Trial part. While no map is committed and ``REPAIR_STATUS.SPARE_BAD`` is clear, a fixed part of every regular pass, tiles 12 to 15 (the last four PERF tiles of sub-pass 0, run with the preload off), runs under a trial map that skips physical pair t and so brings the spare into the logical array. t is 0 after reset and steps by one after every pass that ran a trial part to its end, wrapping from N/2 - 1 to 0. ``REPAIR_STATUS.TRIAL_PAIR`` shows the t of the last pass. The trial part is judged apart from the rest of the pass, which is the regular part. Where the trial part fails and the regular part passes, the lowest failing pair of the trial part decides:

* above t, where the trial map differs from no map: the spare path is suspect. ``REPAIR_STATUS.SPARE_BAD`` is set, ``o_err_correctable`` pulses once and ``IRQ_STATUS.REPAIR_FAIL`` is set. ``MODE_FLOOR`` is left as it is, and the pass counts as passed.
* below t, where the trial map routes as no map does: the pass fails and is diagnosed as if the trial part were regular.

A trial part whose signature fails with no failing pair fails the pass in the same way, with no diagnosed pair.

While ``SPARE_BAD`` is set, passes run without a trial part and no automatic repair is tried. While a map is committed, and in a confirm pass, the whole pass runs under that map, and its trial part is judged as part of the regular part. Such a pass, and every pass while ``SPARE_BAD`` is set, runs no trial map, so it leaves ``TRIAL_RAN`` clear and does not step t.

Failed pass. A pass whose regular part fails is reported as a failed pass, whether a repair follows or not: ``o_err_uncorrectable`` pulses, a fault record is written, ``CNT_SELFTEST_FAIL`` counts it and ``MODE_FLOOR`` becomes TRIPLE. Its fault record gives, in ``FAULT_PASS``, the diagnosed pair and the id of the last job whose completion record was written before the pass started, because PERF results computed since the last passing pass may be wrong. ``REPAIR_LAST_FAIL`` keeps the same fields for the last failed pass, also where the fault queue was full and the record was dropped. Where ``REPAIR_CTRL.AUTO`` is set, no map is committed, no change is pending, ``SPARE_BAD`` and ``FAILED`` are clear and ``PAIR_VALID`` is set, the failed pass makes a pending change that skips the diagnosed pair, marked as automatic in ``REPAIR_STATUS.PENDING_SOURCE``. A failed pass with a map committed, a failed confirm pass and a pass that failed with no pair (by time-out or a stray result) make no change.

Software changes. A write with ``REPAIR_CTRL.MAP_WRITE`` set makes the map given by ``MAP_SKIP`` and ``MAP_PAIR`` of the same write a pending software change, which replaces any change that is pending and not in its confirm pass. ``MAP_SKIP`` clear, or a ``MAP_PAIR`` of N/2, asks for no map. Such a write is refused with SLVERR, and changes nothing, from the start cycle to the last cycle of a confirm pass, or where ``MAP_SKIP`` is set and ``MAP_PAIR`` is above N/2. A refused write leaves ``AUTO``, ``MAP_SKIP`` and ``MAP_PAIR`` as they were and has no ``CLEAR`` effect. The running job keeps the map it runs under, and its tiles are raised to TRIPLE like any rise of the rate level. The change takes effect only through the confirm pass after the job's completion record. Write ``REPAIR_CTRL.CLEAR`` to clear ``FAILED``, ``SPARE_BAD`` and ``DROPPED``. It does not change the map and is accepted during a confirm pass. Where a bit is set by an event in the cycle of a ``CLEAR`` write, it stays set.

Map copies. The array holds the map in four copies, one for each class of PE by row and column parity, and each multiplexer of a chain is steered by the copy of its class alone. The copies of one output in DUAL and TRIPLE lie in different classes, so an upset of one copy can change at most one copy of any output. Each copy reloads in every cycle from the majority of the four, where at least three copies agree, and otherwise keeps its value. Where one copy differs from the other three:

* the copy is corrected in the next cycle, ``CNT_MAP_CORR`` counts the event and ``o_err_correctable`` pulses once;
* every tile that then has operands in the feeders' chain lanes or the array, or whose verdict the drain checker has not yet given, is treated as mismatched in every mode, PERF included, as a tile with a parity error is;
* where a PERF tile that has already been judged still has results in the array or the drain lanes, those results can no longer be held back, so the event is reported as a map error instead (below);
* a self-test pass that runs is abandoned.

Where no three copies agree, or in the PERF case above, ``o_err_uncorrectable`` pulses once, ``IRQ_STATUS.REPAIR_FAIL`` and ``REPAIR_STATUS.MAP_ERROR`` are set, and a running job is aborted with status ``MAP_ERROR``. No job starts until the restore step has loaded the committed map, which clears ``MAP_ERROR``. The pending map and the committed map are held with parity. Where a parity error is found in the pending map, the change is dropped, ``REPAIR_STATUS.DROPPED`` is set, ``IRQ_STATUS.REPAIR_FAIL`` is set and ``o_err_uncorrectable`` pulses once. Where it is found in the committed map, the committed map becomes no map, ``FAILED`` and ``DROPPED`` are set, and the same report is made.

Limits. One spare pair repairs one faulty pair. A second faulty pair, a faulty spare, a fault in the drain checker, the feeders or the multiplexers in use, and any fault that the self-test cannot place in one pair stay uncorrectable. They fail the confirm pass or every later pass, with the behaviour of a failed pass. A transient upset during a pass can fail a healthy pair, and with ``AUTO`` set the spare is then spent on it.

Fault-rate level
~~~~~~~~~~~~~~~~

The rate level raises the mode when mismatches come often. Mismatched tiles of jobs, one per fault record of the drain checker, are counted in consecutive windows of ``FAULT_WINDOW`` cycles. The records of a failed self-test are not counted. The count of a window saturates at 255. The rules are:

* In the cycle after the count of the current window reaches ``FAULT_THRESHOLD[7:0]``, the rate level becomes at least DUAL. In the cycle after it reaches ``FAULT_THRESHOLD[15:8]``, the rate level becomes TRIPLE (DUAL in a build without TRIPLE). A threshold of zero leaves its step off.
* When a window ends, the rate level becomes the highest level that the count of that window reached, or PERF where it reached none. A mismatched tile in the last cycle of a window counts in that window.
* The first window starts in the first cycle after reset. A write to ``FAULT_WINDOW`` or ``FAULT_THRESHOLD`` ends the current window without changing the rate level and starts a new window, with a count of zero, two cycles after the write.
* A ``FAULT_WINDOW`` of zero holds the rate level at PERF and counts nothing. A pending repair change still raises it to TRIPLE (see "Spare-column repair").

Like a floor or alert level, a rise of the rate level is taken at the next tile boundary of the running layer, and a fall when a layer starts with no other layer in flight (see "Modes").

Scrub schedule
~~~~~~~~~~~~~~

The scratchpad scrub starts a step, one word of every bank, every ``SCRUB_INTERVAL`` cycles while the synchronized radiation alert (``STATUS.RAD_ALERT``) is low, and every ``SCRUB_INTERVAL_ALERT`` cycles while it is high, as the "Scrub" section describes. The scrub uses a new interval from the second cycle after the synchronized alert changes or either register takes a new value. ``SCRUB_SWEEPS`` counts the sweeps that have covered every scratchpad word.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Push to a full job queue
     - Refused with SLVERR and counted, unless a job leaves in the same cycle
   * - Completion record and ``CPL_POP`` in one cycle
     - Both take effect. A pop of an empty queue does nothing, even if a record arrives in the same cycle.
   * - Fault record and ``FAULT_POP`` in one cycle, fault queue full
     - The pop takes effect and the record is stored
   * - ``IRQ_STATUS`` write-1-to-clear and a new event on the same bit
     - The bit stays set
   * - Counter clear and new events in one cycle
     - The counter holds the count of that cycle's events afterwards (1 for a single event)
   * - A read and a write of one register in one cycle
     - The read returns the value before the write
   * - Register write while a job runs
     - A rise of ``MODE_FLOOR`` or ``ALERT_MODE`` takes effect at the next tile boundary, and a fall as described in "Modes". ``ALERT_HOLDOFF`` is loaded into the hold-off count in every cycle in which the synchronized alert is high, so a write applies from the next fall of the alert, and a hold-off that is already counting keeps its length. ``AXI_ATTR`` applies to bursts formed after the write acts. Up to two bursts of each address channel that are already formed, the one presented included, keep the old attributes. ``CTRL.LAYER_REPLAY`` is sampled in the last cycle of DRAIN.
   * - ``CTRL.STOP`` during a burst
     - The burst completes, and no new burst is issued until ``STOP`` is cleared
   * - ``CTRL.FLUSH`` while a job runs
     - The running job continues. Queued jobs are removed.
   * - ``CTRL.FLUSH`` in the cycle in which a job is taken
     - The job that is taken runs. Every other queued job is removed.
   * - ``SELFTEST_CTRL.START`` written in the cycle in which a job is taken, alert level low
     - The job runs first, and the pass starts after its completion record. No job is taken from the next cycle until the pass has ended.
   * - ``SELFTEST_CTRL.START`` while a pass is requested or running, or while an abandoned pass waits for the alert level to fall
     - No effect
   * - A self-test request while the alert level is high and a job is queued or running
     - The jobs run. The pass starts in the first cycle with no job queued or running and idle compute units.
   * - A rise of the alert level while a pass runs, in any of its cycles but the last
     - The pass is abandoned, the array is handed back within 16 cycles, and the pass runs again after the alert level has fallen
   * - A job pushed in the start cycle of a pass, or queued in any later cycle of it, while the alert level is high
     - The pass is abandoned and the job is taken once the array is handed back, within 16 cycles
   * - A job pushed during a pass while the alert level is low
     - The job waits for the end of the pass, unless the alert level rises first
   * - Failed self-test and a write of ``MODE_FLOOR`` in one cycle
     - ``MODE_FLOOR`` becomes TRIPLE (DUAL in a build without TRIPLE)
   * - ``REPAIR_CTRL.MAP_WRITE`` while a job runs
     - The job runs to its end under the committed map, its tiles raised to TRIPLE from the next tile boundary like a rise of the rate level. The confirm pass runs after the job's completion record.
   * - ``REPAIR_CTRL.MAP_WRITE`` while a change is pending and its confirm pass has not started
     - The new change replaces the pending one
   * - ``REPAIR_CTRL.MAP_WRITE`` from the start cycle to the last cycle of a confirm pass
     - Refused with SLVERR, nothing changes
   * - ``REPAIR_CTRL.MAP_WRITE`` in the last cycle of a pass that is not a confirm pass
     - The write takes effect after the pass's outcome, so it replaces an automatic change made by that pass
   * - ``REPAIR_CTRL.CLEAR`` and an event that sets ``FAILED``, ``SPARE_BAD`` or ``DROPPED`` in one cycle
     - The bit stays set
   * - ``MODE_FLOOR`` write in the cycle of a commit that would restore it
     - The written value is kept
   * - A rise of the alert level while a confirm pass runs
     - The pass is abandoned, the committed map is loaded again, and the change stays pending until the pass can run again after the alert level has fallen
   * - Reset while a change is pending or a confirm pass runs
     - The map is cleared, the change is lost and the array computes without a map from the first cycle after reset
   * - Failed pass, ``AUTO`` set and a map already committed
     - No change is made. The failure is reported as usual.
   * - Map copy corrected in the cycle in which a tile's verdict is given
     - The tile is treated as mismatched
   * - Map copy corrected while a judged PERF tile still has results in the array
     - Map error: the job is aborted with ``MAP_ERROR``
   * - Mismatched tile in the last cycle of a fault-rate window
     - Counted in that window
   * - Two scratchpad accesses to one word
     - Served one after the other in the order the scratchpad grants them. A read granted after a write returns the written data. Where a transfer and a compute layer that run at the same time touch the same word, the order is free, so jobs that need an order must set ``WAIT``.
   * - A tile of the issuing layer reads a byte that the retiring layer has still to write
     - The tile waits until that write is done. Tiles behind it wait too, because tiles are issued in order.
   * - A transfer and two overlapped compute layers touch the same word
     - The order between the transfer and the layers is free, as for one layer. Set ``WAIT`` on the later descriptor where an order is needed.
   * - A mode rise with ``CTRL.LAYER_REPLAY`` set while two layers are in flight
     - Only the issuing layer starts again from its first tile. The retiring layer finishes in its own mode and is written once.
   * - A mismatch in a retiring-layer tile while the issuing layer has issued tiles
     - The failing tile and every later tile of both layers are computed again, and each output is written once by the surviving execution
   * - A scrub and a client access to one word
     - Served one after the other in either order. A read returns the corrected data either way, and a write is kept.
