Ironbridge-Sort interface specification
=======================================

Ironbridge-Sort merges up to 4,096 sorted runs of fixed-size entries into one
sorted stream. You place job descriptors in a submission ring in memory and
write the ring's tail index to the doorbell register. The block fetches each
descriptor, reads the run table and the runs through its AXI4 read manager,
merges the runs on normalized keys and writes the merged stream, a completion
record and, on a fault, an error record through its AXI4 write manager. This
page defines everything that is visible at the ports and registers. The
tree-internal figures at the end are given because the bound checkers and
proofs test them.

Parameters
----------

The block is built from one configuration with the parameters below. The
product build uses the defaults.

.. list-table::
   :header-rows: 1

   * - Parameter
     - Product
     - Layout build
     - Meaning
   * - ``LEVELS``
     - 12
     - 8
     - Tree levels. The block merges up to ``2**LEVELS`` runs.
   * - ``DEEP_LEVELS``
     - 7
     - 7
     - Root-ward levels whose logical FIFOs are 8 entries deep.
   * - ``KEY_W``
     - 132
     - 132
     - Normalized key width in bits.

Ports
-----

All ports are synchronous to ``clk``. Output ports are driven from registers.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - Core clock, 450 MHz target
   * - ``rst_n``
     - in
     - 1
     - Synchronous active-low reset, also ARESETn of all three AXI interfaces
   * - ``irq``
     - out
     - 1
     - Level interrupt, ``|(IRQ_STATUS & IRQ_ENABLE)``
   * - ``s_axil_awaddr``, ``s_axil_awprot``, ``s_axil_awvalid``, ``s_axil_awready``
     - in/out
     - 12, 3, 1, 1
     - AXI4-Lite write address
   * - ``s_axil_wdata``, ``s_axil_wstrb``, ``s_axil_wvalid``, ``s_axil_wready``
     - in/out
     - 32, 4, 1, 1
     - AXI4-Lite write data
   * - ``s_axil_bresp``, ``s_axil_bvalid``, ``s_axil_bready``
     - out/in
     - 2, 1, 1
     - AXI4-Lite write response
   * - ``s_axil_araddr``, ``s_axil_arprot``, ``s_axil_arvalid``, ``s_axil_arready``
     - in/out
     - 12, 3, 1, 1
     - AXI4-Lite read address
   * - ``s_axil_rdata``, ``s_axil_rresp``, ``s_axil_rvalid``, ``s_axil_rready``
     - out/in
     - 32, 2, 1, 1
     - AXI4-Lite read data
   * - ``m_axi_rd_arid``, ``m_axi_rd_araddr``, ``m_axi_rd_arlen``, ``m_axi_rd_arsize``, ``m_axi_rd_arburst``, ``m_axi_rd_arcache``, ``m_axi_rd_arprot``, ``m_axi_rd_arvalid``, ``m_axi_rd_arready``
     - out/in
     - 7, 48, 8, 3, 2, 4, 3, 1, 1
     - AXI4 read address
   * - ``m_axi_rd_rid``, ``m_axi_rd_rdata``, ``m_axi_rd_rresp``, ``m_axi_rd_rlast``, ``m_axi_rd_rvalid``, ``m_axi_rd_rready``
     - in/out
     - 7, 512, 2, 1, 1, 1
     - AXI4 read data
   * - ``m_axi_wr_awid``, ``m_axi_wr_awaddr``, ``m_axi_wr_awlen``, ``m_axi_wr_awsize``, ``m_axi_wr_awburst``, ``m_axi_wr_awcache``, ``m_axi_wr_awprot``, ``m_axi_wr_awvalid``, ``m_axi_wr_awready``
     - out/in
     - 7, 48, 8, 3, 2, 4, 3, 1, 1
     - AXI4 write address
   * - ``m_axi_wr_wdata``, ``m_axi_wr_wstrb``, ``m_axi_wr_wlast``, ``m_axi_wr_wvalid``, ``m_axi_wr_wready``
     - out/in
     - 512, 64, 1, 1, 1
     - AXI4 write data
   * - ``m_axi_wr_bid``, ``m_axi_wr_bresp``, ``m_axi_wr_bvalid``, ``m_axi_wr_bready``
     - in/out
     - 7, 2, 1, 1
     - AXI4 write response

Every AR and AW request uses ``INCR`` bursts of 64-byte beats
(``AxSIZE`` = 6), ``AxCACHE`` = ``4'b0011`` and ``AxPROT`` = ``3'b000``.

Reset
-----

``rst_n`` resets every control register, counter, queue, table valid bit and
state machine. RAM contents are not reset, and no behavior depends on them.
The block registers ``rst_n`` and copies it into one register per unit, and
its AXI outputs are registers of the units, so the ports follow ``rst_n``
three clock edges late. Counting the rising edges of ``clk`` at which
``rst_n`` is sampled low or high:

.. list-table::
   :header-rows: 1

   * - Port behavior
     - Edges
   * - Every VALID and READY output of the three AXI ports and ``irq`` are low
     - from the fourth edge that samples ``rst_n`` low up to the third edge that samples it high
   * - Every port accepts a transfer
     - from the fourth edge that samples ``rst_n`` high

``rst_n`` must be held low for at least three edges. At the fourth edge that
samples ``rst_n`` high, ``s_axil_awready``, ``s_axil_wready``,
``s_axil_arready``, ``m_axi_rd_rready`` and ``m_axi_wr_bready`` are high,
so an AXI4-Lite access or a response presented earlier is taken at that edge
and an AXI4-Lite access completes normally. No port accepts a transfer at an
earlier edge, while the logic behind it is still in reset. At the first three
edges of a reset the units still run, and a VALID output can still be high.
The attached interconnect and memories take no transfer then, because
``rst_n`` is also their ARESETn, and a reset discards every outstanding read
and write. A response that still arrives after the reset carries an ID that is not
outstanding, so it is dropped and counted (``RD_STRAY`` or ``WR_STRAY``).

The block has one clock domain, so there is no partial reset.

Operation
---------

A job runs as follows.

1. Software writes descriptors into the submission ring and writes the new
   tail index to ``SQ_TAIL``. While ``CTRL.ENABLE`` is set and the block is
   idle, it fetches the descriptor at ``SQ_HEAD`` and advances ``SQ_HEAD``.
2. The descriptor is checked. A bad descriptor completes at once with status
   failed (1), unit job engine, and moves no data.
3. For a merge job, the run table is read in 256-byte bursts. Chunk reads for
   each run start as its run-table entry arrives.
4. Entries are merged in ascending (normalized key, run index) order and
   written to the output area as one sequential stream.
5. When the last output burst has been acknowledged and the end-of-job checks
   pass, a completion record is written to the completion ring, ``CQ_TAIL``
   advances and ``IRQ_STATUS.CQ`` is set.

Every job with status failed writes an error record to the error ring
(``EQ_TAIL`` advances and ``IRQ_STATUS.EQ`` is set) before its completion
record. An aborted or preempted job writes only its completion record. Jobs run one at a time, in ring order. When the descriptor read itself
fails, the job completes with tag 0 and opcode 0, and ``SQ_HEAD`` advances past
the slot.

Rings
-----

Each ring is an array of ``2**SIZE`` slots of 64 bytes at a 64-byte aligned
base address. ``HEAD`` is the consumer index and ``TAIL`` the producer index,
both in the range 0 to ``2**SIZE - 1``. A ring is empty when ``HEAD`` equals
``TAIL`` and full when ``TAIL + 1`` equals ``HEAD`` modulo the ring size, so a
ring holds at most ``2**SIZE - 1`` records.

.. list-table::
   :header-rows: 1

   * - Ring
     - Producer
     - Consumer
     - When full
   * - Submission (``SQ``)
     - software writes ``SQ_TAIL``
     - block advances ``SQ_HEAD``
     - software must not overrun it
   * - Completion (``CQ``)
     - block advances ``CQ_TAIL``
     - software writes ``CQ_HEAD``
     - the block waits for a free slot before it writes the record
   * - Error log (``EQ``)
     - block advances ``EQ_TAIL``
     - software writes ``EQ_HEAD``
     - the record is dropped and ``ERR_DROPPED`` counts it

Registers
---------

The AXI4-Lite port decodes 12 address bits. Registers are 32 bits wide at
4-byte aligned addresses. A write with ``WSTRB`` other than ``4'hF`` is applied
to the enabled bytes only. An access to an unlisted address returns ``OKAY``,
reads zero and writes nothing. Every access completes with ``OKAY``.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x4942_5331
     - Block identifier
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [3:0] ``LEVELS``, [7:4] ``DEEP_LEVELS``, [15:8] ``KEY_W``, [23:16] AXI ID width (7)
   * - 0x008
     - ``CTRL``
     - RW
     - 0
     - [0] ``ENABLE``. [1] ``ABORT``, [2] ``PREEMPT``: writing 1 issues the command, they read 0
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [0] ``BUSY`` (a job is active), [1] ``DRAINING``, [2] ``CQ_FULL_WAIT``, [3] ``WR_IDS_RETIRED`` (every write ID is retired, no job starts until reset), [15:8] opcode of the active job, 3 while a resume runs, [31:16] its tag
   * - 0x010
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] ``CQ`` (completion record written), [1] ``EQ`` (error record written), [2] ``EQ_DROP`` (error record dropped)
   * - 0x014
     - ``IRQ_ENABLE``
     - RW
     - 0
     - Same bits as ``IRQ_STATUS``
   * - 0x018
     - ``TIMEOUT``
     - RW
     - 0x0010_0000
     - Read and write response timeout in cycles. 0 disables the timeout. A job's reads and writes, its descriptor read included, use the value of the moment its descriptor read is issued.
   * - 0x020
     - ``SQ_BASE_LO``
     - RW
     - 0
     - Bits [31:6] of the submission ring base. Bits [5:0] read 0.
   * - 0x024
     - ``SQ_BASE_HI``
     - RW
     - 0
     - [15:0] bits [47:32] of the base
   * - 0x028
     - ``SQ_SIZE``
     - RW
     - 0
     - [3:0] log2 of the slot count (1 to 15)
   * - 0x02C
     - ``SQ_HEAD``
     - RO
     - 0
     - Index of the next descriptor to fetch
   * - 0x030
     - ``SQ_TAIL``
     - RW
     - 0
     - Doorbell. Software writes the index after its last descriptor.
   * - 0x040 to 0x050
     - ``CQ_BASE_LO``, ``CQ_BASE_HI``, ``CQ_SIZE``, ``CQ_HEAD``, ``CQ_TAIL``
     - RW, RW, RW, RW, RO
     - 0
     - Completion ring, laid out as the submission ring. Software writes ``CQ_HEAD``.
   * - 0x060 to 0x070
     - ``EQ_BASE_LO``, ``EQ_BASE_HI``, ``EQ_SIZE``, ``EQ_HEAD``, ``EQ_TAIL``
     - RW, RW, RW, RW, RO
     - 0
     - Error log ring, laid out as the submission ring. Software writes ``EQ_HEAD``.
   * - 0x080
     - ``CKPT_INFO``
     - RO
     - 0
     - [0] ``WRITTEN``: the last job wrote a checkpoint. [1] ``STANDS``: the last job was a resume that ended without a checkpoint of its own and wrote nothing to the area at its ``src_addr``, so the checkpoint there still stands. A resume whose own descriptor fails ``DESC_BAD``, or whose end-of-job count or checksum check fails, does not set it. The Checkpoint area section lists the ends that do. [2] ``LOADING``: a resume job is loading and checking its checkpoint. It is set from the first checkpoint read until the check passes or the job stops. [3] ``WRITING``: a checkpoint is being written. Bits [1:0] clear when the next descriptor fetch starts, so they stay readable while the block is idle.
   * - 0x084
     - ``RF_STATUS``
     - RO
     - 0
     - [0] ``ACTIVE``: a run-formation job is forming tiles, also when it was resumed from a checkpoint (set once the checkpoint has passed its check). [31:16] tiles fully committed by the current or last run-formation job. A run-formation job clears the field at its start, and a resumed one starts it from the checkpoint's ``tiles_done``.
   * - 0x100 to 0x160
     - error counters
     - RC
     - 0
     - See the counter table
   * - 0x180 to 0x1B0
     - performance counters
     - RC
     - 0
     - See the counter table

``RC`` counters are cleared by a write, never by a read. They are 32 bits and
wrap. A write of any value with a nonzero ``WSTRB`` clears the whole counter,
and a write with ``WSTRB`` 0 is ignored. When a clear and an event fall in the
same cycle, the clear wins and the event is not counted. The 64-bit counters
are read as ``_LO`` then ``_HI``. Reading ``_LO`` copies the upper half into a
holding register that ``_HI`` returns, and a write to either half clears both.

.. list-table::
   :header-rows: 1

   * - Address
     - Counter
     - Counts
   * - 0x100
     - ``ECC_PAY_CORR``
     - Payload staging words with a corrected single-bit error
   * - 0x104
     - ``ECC_PAY_UNCORR``
     - Payload staging words with an uncorrectable error
   * - 0x108
     - ``ECC_KEY_CORR``
     - Key slot, group assembly buffer and run-former tag table reads with a corrected single-bit error
   * - 0x10C
     - ``ECC_KEY_UNCORR``
     - Key slot, group assembly buffer and run-former tag table reads with an uncorrectable error
   * - 0x110
     - ``RD_RETRY``
     - Read bursts reissued after ``SLVERR``
   * - 0x114
     - ``RD_SLVERR``
     - Read burst attempts that ended with ``SLVERR`` on any beat, retries included
   * - 0x118
     - ``RD_DECERR``
     - Read burst attempts that ended with ``DECERR`` on any beat
   * - 0x11C
     - ``RD_TIMEOUT``
     - Read bursts that timed out
   * - 0x120
     - ``RD_STRAY``
     - R beats dropped because their ID was not outstanding or was stale
   * - 0x124
     - ``WR_ERR``
     - B responses other than ``OKAY``
   * - 0x128
     - ``WR_TIMEOUT``
     - Write bursts whose B response timed out
   * - 0x12C
     - ``WR_STRAY``
     - B responses dropped because no burst was outstanding on their ID or the ID was retired
   * - 0x130
     - ``IN_ORDER``
     - Input order faults
   * - 0x134
     - ``OUT_ORDER``
     - Output order faults
   * - 0x138
     - ``ERR_DROPPED``
     - Error records dropped on a full error ring
   * - 0x13C
     - ``STATE_CORR``
     - Control RAM words with a corrected single-bit error
   * - 0x140
     - ``STATE_UNCORR``
     - Control RAM words with an uncorrectable error
   * - 0x144
     - ``TREE_PARITY``
     - Tree FIFO parity errors
   * - 0x148
     - ``CKPT_CORR``
     - Commit-queue and count-table words with a corrected single-bit error
   * - 0x14C
     - ``CKPT_UNCORR``
     - Commit-queue and count-table words with an uncorrectable error
   * - 0x150
     - ``TREE_TABLE``
     - Tree pointer, count and flag table words that failed their check
   * - 0x154
     - ``FREE_CORR``
     - Free-line list words of the payload pool with a corrected single-bit error
   * - 0x158
     - ``ORDER_CORR``
     - Last-key table words of the integrity checker with a corrected single-bit error
   * - 0x15C
     - ``OUT_CORR``
     - Output buffer words (integrity checker output FIFO, write manager data FIFO) with a corrected single-bit error
   * - 0x160
     - ``OFFSET_CORR``
     - Count-table words of the output assembler with a corrected single-bit error
   * - 0x180
     - ``JOBS_DONE``
     - Jobs completed with status good
   * - 0x184
     - ``JOBS_FAILED``
     - Jobs completed with any other status
   * - 0x188, 0x18C
     - ``BUSY_CYCLES_LO``, ``_HI``
     - Cycles with ``STATUS.BUSY`` set
   * - 0x190, 0x194
     - ``OUT_ENTRIES_LO``, ``_HI``
     - Entries taken from the merge tree into the output stream, including those of a failed job
   * - 0x198
     - ``PRED_HOLD``
     - Cycles in which the stall predictor held a request
   * - 0x19C
     - ``RD_BEATS``
     - R handshakes, stray beats included
   * - 0x1A0
     - ``FIRST_WRITE``
     - Cycles from the cycle in which the last job starts its units, once its descriptor (for a resume also its checkpoint) has passed its check and every unit is idle, to its first output AW handshake (not cleared by a job start). This start comes later than the job start of the performance targets, so ``FIRST_WRITE`` is lower than the figure judged against the 24,000-cycle target.
   * - 0x1A4
     - ``TREE_DEFER``
     - Requests deferred by any tree cell
   * - 0x1A8
     - ``CKPT_WRITTEN``
     - Checkpoints written
   * - 0x1AC
     - ``CKPT_CYCLES``
     - Cycles from the last outstanding AXI response of the last stopped job to the end of its completion record's B response (not cleared by a job start). A read or write time-out counts as the response of its burst.
   * - 0x1B0
     - ``RF_TILES``
     - Run-formation tiles whose output bursts have all been acknowledged

Where requests meet
-------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``SQ_TAIL`` written in the cycle the block advances ``SQ_HEAD``
     - Both take effect. The block compares the new tail from the next cycle on.
   * - Software writes ``CQ_HEAD`` in the cycle the block advances ``CQ_TAIL``
     - Both take effect. A waiting completion sees the freed slot one cycle later.
   * - Write to ``CTRL.ABORT`` or ``CTRL.PREEMPT`` while idle
     - Ignored.
   * - ``ABORT`` or ``PREEMPT`` whose ``CTRL`` write completes (AW and W handshakes both done) two or more cycles after the job's last output B
     - Ignored. The job completes with its own status. Up to one cycle after that B the stop is taken, and the checkpoint holds every entry, so a resume from it writes no further output.
   * - ``ABORT`` and ``PREEMPT`` in the same write
     - Treated as ``ABORT``.
   * - ``ABORT`` during a job
     - The job stops, its state is drained, a checkpoint is written where the job type allows, the completion status is aborted and ``CTRL.ENABLE`` is cleared, so no further descriptor is fetched.
   * - ``PREEMPT`` during a job
     - As ``ABORT``, but ``CTRL.ENABLE`` stays set and the next descriptor is fetched.
   * - A fatal fault while a drain is in progress
     - The first fault is recorded. Later faults of the same job are counted only.
   * - ``ABORT`` or ``PREEMPT`` after a job has stopped (during its drain, checkpoint write or records)
     - Ignored. The job completes with its first stop, ``CTRL.ENABLE`` is unchanged, and the checkpoint is written in full.
   * - Two units report a fatal fault in the same cycle
     - The lower unit code is recorded.
   * - Write to a ring ``BASE`` or ``SIZE`` register while ``CTRL.ENABLE`` or ``STATUS.BUSY`` is set
     - Ignored.
   * - ``CTRL.ENABLE`` cleared during a job
     - The job runs to completion. No further descriptor is fetched.
   * - A write to ``CTRL`` in the cycle the block clears ``ENABLE`` after an abort
     - The written ``ENABLE`` value is kept.
   * - ``ABORT`` or ``PREEMPT`` while the descriptor is being fetched
     - The job completes as aborted or preempted without starting.
   * - A record write whose B response is not ``OKAY`` or times out
     - The record is lost and its ring's tail does not advance. ``WR_ERR`` or ``WR_TIMEOUT`` counts it.
   * - An output B times out and arrives late during the drain
     - The late B, and every B of the bursts issued after it on the same ID, is counted in ``WR_STRAY`` and dropped. The checkpoint, error record and completion record go out on another ID and are matched only to their own B responses.
   * - A late B of a retired ID arrives during the next job
     - Counted in ``WR_STRAY`` and dropped. The job's own bursts, on another ID, are committed on their own B responses.
   * - A write ID times out while every other ID is retired
     - The job ends as for any write time-out, its remaining record writes are lost, ``STATUS.WR_IDS_RETIRED`` is set and no further job starts until reset.
   * - A counter clear and an event in the same cycle
     - The clear wins.
   * - ``IRQ_STATUS`` bit written 1 in the cycle its event occurs
     - The bit stays set.
   * - Error ring full when an error record is due
     - The error record is dropped and counted. The completion record still carries every field.
   * - Completion ring full when a completion record is due
     - The block waits with ``STATUS.CQ_FULL_WAIT`` set. It fetches no further descriptor until the record is written.
   * - A read burst and a write burst to the same address
     - The order is free. Software must not let a job's output area overlap its inputs, descriptors or rings.

Descriptor
----------

A descriptor is one 64-byte slot. Multi-byte fields are little-endian.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0x00
     - ``opcode`` (u8)
     - 1 merge, 2 run formation, 3 resume. Any other value fails the descriptor.
   * - 0x01
     - ``entry_size`` (u8)
     - 0 for 16 bytes, 1 for 32 bytes, 2 for 64 bytes
   * - 0x02
     - ``tag`` (u16)
     - Copied into the completion and error records
   * - 0x04
     - ``num_runs`` (u16)
     - Merge: runs in the run table, 1 to ``2**LEVELS``. Otherwise 0.
   * - 0x06
     - ``num_cols`` (u8)
     - Key columns, 1 to 4
   * - 0x07
     - ``flags`` (u8)
     - Reserved, must be 0
   * - 0x08
     - ``src_addr`` (u64)
     - Merge: run table address. Run formation: input array address. Resume: address of the checkpoint to load.
   * - 0x10
     - ``out_addr`` (u64)
     - Output area address, 256-byte aligned
   * - 0x18
     - ``ckpt_addr`` (u64)
     - Checkpoint area that this job writes, 256-byte aligned. A resume whose area equals or overlaps the area it loads at ``src_addr`` is taken to write the loaded area. Every checkpoint area, the one that a resume loads included, must end at or below address ``2**48``, because the block compares areas without wrapping.
   * - 0x20
     - ``col[0..3]`` (u32 each)
     - Key column descriptors, see below. Columns at or beyond ``num_cols`` must be 0.
   * - 0x30
     - ``num_entries`` (u64)
     - Run formation: entries in the input array, at most ``2**(2 x LEVELS + 1)`` (33,554,432 in the product), because the checkpoint's count tables hold one count per tile. A larger value fails the descriptor with ``DESC_BAD``. Otherwise 0.
   * - 0x38
     - ``table_out_addr`` (u64)
     - Run formation: where the formed run table is written. Otherwise 0.

A resume descriptor uses only ``opcode``, ``tag``, ``src_addr`` and
``ckpt_addr``. Every other field is taken from the descriptor copy in the
loaded checkpoint.

Key column descriptor (u32):

.. list-table::
   :header-rows: 1

   * - Bits
     - Field
     - Description
   * - [5:0]
     - ``offset``
     - Byte offset of the column's first byte in the entry
   * - [8:6]
     - ``type``
     - 0 unsigned, 1 two's complement, 2 binary32, 3 binary64, 4 byte string
   * - [11:9]
     - ``width_m1``
     - Width in bytes minus 1. Integers take 1, 2, 4 or 8 bytes, binary32 takes 4, binary64 takes 8 and a byte string 1 to 8.
   * - [12]
     - ``desc``
     - 1 for descending order
   * - [13]
     - ``null_en``
     - 1 if the column has a null bit
   * - [14]
     - ``nulls_last``
     - 1 if nulls sort after every value
   * - [20:15]
     - ``null_offset``
     - Byte offset of the null bit
   * - [23:21]
     - ``null_bit``
     - Bit within that byte. The value is null when the bit is 1.
   * - [31:24]
     - reserved
     - Must be 0

A descriptor fails with code ``DESC_BAD`` when the opcode, entry size, run
count or column count is out of range, a reserved field is not 0, a column
width does not fit its type, a column or its null byte lies outside the entry,
the column widths sum to more than 16 bytes, an address is not aligned as
stated or has bits set above bit 47, a column at or beyond ``num_cols`` is not
0, or a field that the job type does not use is not 0. A column with
``null_en`` 0 must have ``nulls_last``, ``null_offset`` and ``null_bit`` 0.
Because each column adds one null-rank bit, a key never exceeds 132 bits.

The descriptor check comes before any job-type decision. The range of
``num_runs`` is checked only for merge. A resume descriptor is checked for its
opcode and for ``src_addr`` and ``ckpt_addr`` being 256-byte aligned, and its
other fields must be 0. A run-formation descriptor needs ``src_addr`` aligned
to four entries (64, 128 or 256 bytes for 16-, 32- or 64-byte entries), as a
run-table entry's base is, because the input is read in bursts of four entries
that must not cross a 4 KiB boundary. Its ``table_out_addr`` must be 256-byte
aligned.

A run-formation job sorts its input in tiles of T = ``2**(LEVELS + 1)``
entries (8,192 in the product). It writes run t of its
``ceil(num_entries / T)`` runs at ``out_addr + t x T x entry size``, so the
runs form one output stream. After the last output burst has been
acknowledged it writes one run-table entry per run (base, length, reserved 0)
at ``table_out_addr``, and no bytes past the last entry. A good run-formation job has ``out_count`` and
``in_count`` equal to ``num_entries``, and both sums cover those entries. The
run table is not counted. A job with ``num_entries`` 0 completes good and
writes no output and no run table. A job type that this build does
not have then completes with ``UNSUPPORTED``.

Run table
---------

The run table holds ``num_runs`` entries of 16 bytes at a 256-byte aligned
address. It is read in bursts of up to four beats, so four runs per beat.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0x00
     - ``base`` (u64)
     - Address of the run's first entry, aligned to four entries (64, 128 or 256 bytes). Bits [63:48] must be 0.
   * - 0x08
     - ``length`` (u32)
     - Entries in the run, 0 to 2**30 - 1
   * - 0x0C
     - reserved (u32)
     - Must be 0

A run-table entry that breaks these rules fails the job with unit job engine,
code ``RUN_BAD`` and the run's index before its data is read. Entries of one
run must be sorted by normalized key. The first entry found below its
predecessor fails the job with code ``IN_ORDER``, the run and its entry
offset. The run's chunks are read as bursts of four entries (one, two or four
beats). A run's last chunk can hold fewer entries, and its burst is still a
full chunk.

Records
-------

The completion record and the error record have the same 64-byte layout.
The error record holds the same fields as the completion record that follows
it, apart from ``cycles``.

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0x00
     - ``tag`` (u16)
     - The descriptor's tag
   * - 0x02
     - ``opcode`` (u8)
     - The descriptor's opcode
   * - 0x03
     - ``status`` (u8)
     - 0 good, 1 failed, 2 aborted, 3 preempted
   * - 0x04
     - ``unit`` (u8)
     - Unit of the first fatal fault or of the stop (1 for ``ABORTED`` or ``PREEMPTED``), 0 for a good job
   * - 0x05
     - ``code`` (u8)
     - Error code of that fault or stop, 0 for a good job
   * - 0x06
     - ``flags`` (u8)
     - [0] this job wrote a checkpoint, [1] the checkpoint that this resume loaded still stands (as ``CKPT_INFO.STANDS``)
   * - 0x07
     - reserved (u8)
     - 0
   * - 0x08
     - ``run`` (u32)
     - Run of the fault, 0 when none or not applicable
   * - 0x0C
     - ``offset`` (u32)
     - Entry offset of the fault within its run (chunk number x 4 + slot), 0 when none
   * - 0x10
     - ``out_count`` (u64)
     - Output entries of the bursts whose B response was ``OKAY``, up to the first burst whose B response was not ``OKAY`` or timed out
   * - 0x18
     - ``out_sum`` (u64)
     - Checksum of those entries
   * - 0x20
     - ``in_count`` (u64)
     - Input entries counted
   * - 0x28
     - ``in_sum`` (u64)
     - Checksum of those entries
   * - 0x30
     - ``cycles`` (u64)
     - Cycles from descriptor fetch to the record write. Tests do not compare it.
   * - 0x38
     - reserved (u64)
     - 0

A good merge job has ``in_count`` equal to ``out_count`` equal to the sum of
the run lengths, and ``in_sum`` equal to ``out_sum``.

Units and error codes
---------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Code
     - Name
     - Meaning
   * - 1 job engine
     - 0x01
     - ``DESC_BAD``
     - Descriptor out of range
   * - 1 job engine
     - 0x02
     - ``RUN_BAD``
     - Run-table entry out of range (``run`` names it)
   * - 1 job engine
     - 0x03
     - ``CKPT_BAD``
     - Checkpoint failed its load check
   * - 1 job engine
     - 0x04
     - ``UNSUPPORTED``
     - Job type not available in this build
   * - 1 job engine
     - 0x05
     - ``ABORTED``
     - Stopped by ``CTRL.ABORT``
   * - 1 job engine
     - 0x06
     - ``PREEMPTED``
     - Stopped by ``CTRL.PREEMPT``
   * - 2 read scheduler
     - 0x10
     - ``RD_SLVERR``
     - Third ``SLVERR`` on one burst
   * - 2 read scheduler
     - 0x11
     - ``RD_DECERR``
     - ``DECERR`` on any beat
   * - 2 read scheduler
     - 0x12
     - ``RD_TIMEOUT``
     - A read burst exceeded ``TIMEOUT``
   * - 2 read scheduler
     - 0x13
     - ``STATE_ECC``
     - Uncorrectable error in the per-run fetch state or the ID table
   * - 3 staging
     - 0x20
     - ``PAY_ECC``
     - Uncorrectable payload word
   * - 4 merge tree
     - 0x21
     - ``KEY_ECC``
     - Uncorrectable key slot. The key slot also holds the entry's payload tag, so the committed output ends at the latest before the burst holding the entry, which is never issued, and no payload line is read for it or any later entry of the job.
   * - 3 staging
     - 0x22
     - ``FREE_ECC``
     - Uncorrectable word in the free-line list of the payload pool. ``run`` and ``offset`` are 0.
   * - 3 staging
     - 0x23
     - ``LINE_LOST``
     - After the drain of a job, the free-line list does not hold every line of the pool. ``run`` is 0 and ``offset`` is the number of lines found.
   * - 3 staging
     - 0x24
     - ``FCST_PARITY``
     - Parity error in a node or slot of the forecast tree. ``run`` is the run of the slot or of the winner read, ``offset`` is 0.
   * - 3 staging
     - 0x25
     - ``FCST_PICK``
     - The forecast tree offered a run whose waiting bit is clear. ``run`` is that run, ``offset`` is 0.
   * - 4 merge tree
     - 0x30
     - ``TREE_PARITY``
     - Parity error in a tree FIFO. The committed output ends at the latest before the burst holding the entry, which is never issued, and no payload line is read for it or any later entry of the job.
   * - 4 merge tree
     - 0x31
     - ``TREE_TABLE``
     - A word of a tree pointer, count or flag table failed its check. ``run`` is the run for a leaf table and the channel for a cell table, and ``offset`` is the cell's level (1 at the root).
   * - 6 write manager
     - 0x40
     - ``WR_RESP``
     - B response other than ``OKAY``
   * - 6 write manager
     - 0x41
     - ``WR_TIMEOUT``
     - A B response exceeded ``TIMEOUT``
   * - 7 integrity
     - 0x50
     - ``IN_ORDER``
     - A run's entry is below its predecessor
   * - 7 integrity
     - 0x51
     - ``OUT_ORDER``
     - The output pair is below its predecessor
   * - 7 integrity
     - 0x52
     - ``COUNT``
     - Input and output entry counts differ at job end
   * - 7 integrity
     - 0x53
     - ``CHECKSUM``
     - Input and output checksums differ at job end
   * - 7 integrity
     - 0x54
     - ``ORDER_ECC``
     - Uncorrectable word in the per-run last-key table (``run`` and ``offset`` name the entry being checked)
   * - 7 integrity, 6 write manager
     - 0x55
     - ``OUT_ECC``
     - Uncorrectable word in the integrity checker's output FIFO (unit 7) or the write manager's data FIFO (unit 6). ``run`` and ``offset`` name the first entry of the word, and are both 0xFFFFFFFF when the error lies in the bits that hold them. The committed output ends before the burst holding the word. From unit 7 that burst is never issued. From unit 6 its AW is already out, so it and every later burst of the job are written with ``WSTRB`` clear from the failing beat on.
   * - 5 output assembler
     - 0x56
     - ``OFFSET_ECC``
     - Uncorrectable word in the output assembler's per-run count table. ``run`` is the entry's run and ``offset`` is 0xFFFFFFFF. The committed output ends before the burst holding the entry, which is never issued.
   * - 8 checkpoint manager
     - 0x60
     - ``CKPT_ECC``
     - Uncorrectable word in the commit queue or a count table. ``run`` is the first run of the word, 0 for the commit queue.
   * - 9 run former
     - 0x70
     - ``RF_ECC``
     - Uncorrectable word (key or payload location) in the group assembly buffer of the run former. ``run`` is the tile and ``offset`` the entry's position within the tile.

Unit code 10 (CSR block) is reserved for faults of that unit. For a read fault,
``run`` and ``offset`` name the first entry of the failed chunk. In a run-formation job
every chunk is loaded as its own run, so ``run`` names the leaf (0 to
``2**LEVELS - 1``) that the chunk was loaded into and ``offset`` counts from
the chunk's first entry. ``RF_ECC`` follows its own rule in the table. For a control
read (descriptor, run table or checkpoint), ``run`` is 0 and ``offset`` is 0.
``STATE_ECC`` names the run with ``offset`` 0, because the fetch state and
the ID table belong to the run rather than to one chunk.
For a ``WR_RESP`` or ``WR_TIMEOUT`` of an output burst, ``run`` and ``offset``
name the first entry of the failed burst. In run formation they are the leaf
and the offset (0 to 3) that the output assembler gives that entry. A record,
run-table or checkpoint burst holds no entry, so a fault of such a burst
reports ``run`` 0 and ``offset`` 0.

An entry below both its run's predecessor and the output's last pair reports
``IN_ORDER``.

Normalized key
--------------

Every key column becomes one null-rank bit followed by 8 x width value bits.
The columns are concatenated with column 0 most significant, and the result is
left-aligned in ``KEY_W`` = 132 bits with zero fill. Unsigned comparison of two
normalized keys gives the requested order.

The value bits are formed from the column's bytes, read little-endian for
integers and floats and in memory order for byte strings.

.. list-table::
   :header-rows: 1

   * - Type
     - Value bits before the order step
   * - unsigned
     - The value as it is
   * - two's complement
     - The value with its sign bit (bit 8 x width - 1) inverted
   * - binary32, binary64
     - First -0.0 becomes +0.0 and every NaN becomes the canonical quiet NaN (0x7FC0_0000 or 0x7FF8_0000_0000_0000). A value with sign 0 then has its sign bit inverted, and a value with sign 1 has every bit inverted.
   * - byte string
     - Byte 0 of the column is the most significant byte

The order step follows. For a descending column every value bit is inverted,
and a NaN's value bits are then set to all ones, so NaN sorts after every
number in both orders. An ascending NaN keeps the encoding 0xFFC0_0000 or
0xFFF8_0000_0000_0000, which is also above every number.

The null-rank bit of a column with ``null_en`` set is 0 for a null and 1 for a
value when nulls come first, and 1 for a null and 0 for a value when
``nulls_last`` is set. A null column has all value bits 0 in either order. A
column without a null bit has a null-rank bit of 1.

For example, one ascending binary64 column without a null bit encodes 2.5
(0x4004_0000_0000_0000) as rank 1 followed by 0xC004_0000_0000_0000, so the
key is ``{1'b1, 64'hC004_0000_0000_0000, 67'b0}``.

Checksum
--------

The checksum of a set of entries is the sum modulo 2**64 of one CRC per entry.
The CRC is CRC-64/XZ over the entry's 16, 32 or 64 bytes in memory order:
polynomial 0x42F0_E1EB_A9EA_3693, reflected input and output, initial value
and final XOR 0xFFFF_FFFF_FFFF_FFFF. The CRC of the ASCII string
``123456789`` is 0x995D_C9BB_DF19_39FA.

The input side adds the entries of a chunk when its burst completes with every
beat ``OKAY`` and every earlier chunk of the run has been added. Slots beyond
the end of a run are not added. A retried burst is added once. The output side
adds an entry when it enters the write buffer, and ``out_count`` and
``out_sum`` in a record cover the acknowledged bursts.

Read traffic
------------

.. list-table::
   :header-rows: 1

   * - Rule
     - Value
   * - Outstanding read bursts
     - At most 128, one per ARID 0 to 127
   * - Chunk burst
     - 1, 2 or 4 beats for 16-, 32- or 64-byte entries, never crossing 4 KiB
   * - Control reads
     - Descriptor 1 beat, run table and checkpoint up to 4 beats per burst
   * - ARID reuse
     - An ARID is reissued only after the ``RLAST`` of its previous burst
   * - R interleaving
     - Beats of different IDs may interleave in any order
   * - ``SLVERR`` on any beat
     - The burst's data is discarded and the burst is reissued, at most twice. A third ``SLVERR`` ends the job.
   * - ``DECERR`` on any beat
     - Ends the job
   * - Timeout
     - A burst without its ``RLAST`` within ``TIMEOUT`` cycles of its AR handshake (detected within a further 256 cycles) ends the job. Its ID becomes stale. Its later beats are dropped and counted, and the ID returns to the pool on its ``RLAST``.
   * - R beat with an ID that is not outstanding
     - Dropped and counted in ``RD_STRAY``
   * - ``RREADY``
     - Low only while the staging bank of the arriving beat has no room, or during reset

Write traffic
-------------

.. list-table::
   :header-rows: 1

   * - Rule
     - Value
   * - Write IDs
     - AWIDs 0 to 3. Every burst goes out on the current ID, which is 0 after reset and changes only when it is retired, so all output bursts of a job share one ID and their B responses return in issue order.
   * - Output bursts
     - 256 bytes (4 beats) at consecutive addresses from ``out_addr``. Only the final burst of a job can be shorter, with ``WSTRB`` clearing the bytes past the last entry.
   * - Records and checkpoints
     - One beat per record, up to 4 beats per checkpoint burst, on the current ID
   * - AW issue
     - Only once the whole burst is in the write buffer and checked
   * - W order
     - W beats follow AW order, and W never precedes its AW by more than the burst in the buffer
   * - Outstanding write bursts
     - At most 128 per AWID
   * - B matching
     - In issue order on the current ID
   * - B other than ``OKAY``
     - Ends the job. No later burst is committed.
   * - Timeout
     - A burst without its B within ``TIMEOUT`` cycles (detected within a further 4 cycles) retires its ID and counts in ``WR_TIMEOUT``. An output burst's time-out ends the job with ``WR_TIMEOUT``. A record's time-out loses that record. Every other burst already issued on the ID is given up with it: nothing more on the ID is committed, and a record among them is lost. The drain does not wait for them.
   * - Retired ID
     - Takes no new AW. Each later B on it is dropped and counted in ``WR_STRAY``, and is never taken as the response of another burst. The ID is used again once every burst issued on it has been answered. The next bursts, the drain's checkpoint, error record and completion record among them, go out on the lowest ID that is not retired.
   * - Every ID retired
     - ``STATUS.WR_IDS_RETIRED`` is set until reset. No descriptor is fetched and no AW is issued. A record that is due is dropped without a write, and its ring's tail does not advance.
   * - A B that never arrives
     - A subordinate fault that only ``rst_n`` clears. Its ID stays retired until then, and the other IDs carry the traffic.
   * - B with no outstanding burst on its AWID
     - Dropped and counted in ``WR_STRAY``

Checkpoint area
---------------

A job writes its checkpoint to ``ckpt_addr`` after an abort, a preempt or a
fatal fault once it has started, which is before its first chunk read. A
merge whose run-table read fails before it has started writes a cleared
checkpoint (below). Record flag [0] shows whether a job wrote one. The area
holds a 256-byte header, the committed counts and the arrived counts, which is
256 + 8 x ``2**LEVELS`` bytes (33,024 in the product).

.. list-table::
   :header-rows: 1

   * - Byte
     - Field
     - Description
   * - 0x000
     - descriptor copy
     - The job's original 64-byte descriptor
   * - 0x040
     - ``magic`` (u32)
     - 0x4942_5343
   * - 0x044
     - ``flags`` (u32)
     - [0] valid, [1] a last committed pair is present
   * - 0x048
     - ``out_count`` (u64)
     - Committed output entries
   * - 0x050
     - ``out_sum`` (u64)
     - Checksum of the committed entries
   * - 0x058
     - ``in_count`` (u64)
     - Input entries counted
   * - 0x060
     - ``in_sum`` (u64)
     - Checksum of the counted input entries
   * - 0x068
     - ``last_run`` (u32)
     - Run of the last committed entry
   * - 0x06C
     - ``tiles_done`` (u32)
     - Run formation: tiles fully committed
   * - 0x070
     - ``last_key`` (u8 x 32)
     - Normalized key of the last committed entry, bit 0 in byte 0, bits above 131 zero
   * - 0x090
     - reserved
     - 0 up to 0x0FF
   * - 0x100
     - ``committed[r]`` (u32 each)
     - Entries of run r already committed to the output, for r below ``2**LEVELS``
   * - 0x100 + 4 x ``2**LEVELS``
     - ``arrived[r]`` (u32 each)
     - Length of the prefix of run r that the input totals cover

Resume rules. A resume job loads the checkpoint and checks it. The sum of
``committed[r]`` must equal ``out_count`` and ``committed[r] <= arrived[r] <=
length`` must hold for every run, or the job fails with ``CKPT_BAD``. Run r is
read from entry ``committed[r]``, and the output continues at ``out_addr +
out_count x entry_size``. Input entries below ``arrived[r]`` are not added to
the input totals again. A run with ``committed[r] > 0`` also reads entry
``committed[r] - 1`` to seed its input-order check. The resumed job's output
bytes and final records equal those of an uninterrupted job.

A job whose end-of-job count or checksum check fails writes a checkpoint with
every ``committed[r]``, every ``arrived[r]``, every count and sum and the last
pair cleared, so a resume recounts every input entry from the start. The
descriptor copy, the magic and flag [0] are kept. A merge that fails after
its run-table read has begun but before it starts writes the same cleared
checkpoint, and its records carry totals of 0.

A run-formation checkpoint records the last fully committed tile boundary in
``tiles_done``, with the input and output totals at that boundary. Tiles below
``tiles_done`` have ``committed[t]`` and ``arrived[t]`` equal to their length,
and later tiles have 0. ``out_count`` and ``in_count`` equal
``tiles_done x 2**(LEVELS + 1)``, and the last pair is the last entry of tile
``tiles_done - 1``, with ``last_run`` equal to ``tiles_done - 1``. A resume
forms the next tile again from its start, and its input, output and run table
continue exactly as in the uninterrupted job.

The header is checked first, then the run-table entries (``RUN_BAD``), then
the counts against the run lengths (``CKPT_BAD``). A resume also fails with
``CKPT_BAD`` when the magic is wrong, flag [0] is clear, the descriptor copy is
not a valid merge or run-formation descriptor, a count for a run at or beyond
``num_runs`` is not 0, or a run-formation checkpoint's counts are not exactly
its finished tiles. A run-formation checkpoint also fails when its
``in_count`` differs from its ``out_count`` or its ``in_sum`` from its
``out_sum``, because every entry below the boundary has been read and written
exactly once. A resumed job's records carry the resume descriptor's ``tag``
and ``opcode``, and every other field equals that of the uninterrupted job.

No checkpoint is written before the loaded one has passed its check. A resume
whose descriptor passes its own check sets record flag [1] and
``CKPT_INFO.STANDS`` when it ends in one of these ways:

* It ends before its start, which includes every stop before its loaded
  checkpoint has passed its check and every ``CKPT_BAD`` or ``RUN_BAD`` that
  the check finds. It writes no checkpoint, and its totals are 0.
* A run-table entry fails ``RUN_BAD`` after its start. It writes no
  checkpoint, and its totals are 0.
* It writes the counts that it reached after a stop, after a fatal fault
  following its start, or after a failed run-table write of a run formation,
  and that write fails in an area that does not overlap the loaded one. Its
  totals are the counts that it reached.

A failed checkpoint write into the loaded area, or into an area that overlaps
it, sets neither flag, because the write may already have changed the loaded
checkpoint. A resume whose end-of-job count or checksum check fails and whose
cleared checkpoint then fails to write sets neither flag either. A resume
whose own descriptor fails ``DESC_BAD`` sets neither flag [1] nor
``CKPT_INFO.STANDS``.

A stopped job writes its checkpoint when it was started and no run-table
entry failed its check, also when it stopped while the run table was still
being read, because a resume checks the whole table again. A merge whose
run-table read fails, or whose unit reports a fault, after the read has begun
and before the job has started writes a cleared checkpoint: the header with
the descriptor copy, the magic and flag [0], and every total, pair and count
0. This is the image of a merge stopped in the cycle after its start. A job
that fails with ``DESC_BAD``, ``RUN_BAD`` or a failed descriptor read writes
none.

When a count-table word is uncorrectable while the checkpoint is written, the
block writes the rest of the checkpoint and then rewrites header bytes 0x040
to 0x07F with flag [0] clear, so a resume fails with ``CKPT_BAD``. The record
keeps the job's first fault and its flag [0] is clear. An uncorrectable
commit-queue word stops the job with ``CKPT_ECC`` (run 0), and the checkpoint
is written cleared as after a failed end-of-job check.

Performance targets
-------------------

The targets are measured by ``make test`` with a memory model of 500-cycle
read latency and full bandwidth. B responses return in order 50 cycles after
each burst's last W beat.

The steady-state merge rate is taken over the middle 80% of the job's output
W beats. The window starts at output beat ``n / 10`` and ends at beat
``n - 1 - n / 10``, where ``n`` is the number of output data beats of the
job. The rate is the number of entries carried by beats ``n / 10 + 1`` to
``n - 1 - n / 10``, divided by the cycles from the handshake of the first
window beat to that of the last. The 0.99 target is judged over this window
only. The rate over the whole output, from the first to the last output data
beat, is reported beside it and has no target, because it includes the
initial fill and the drain.

The run-formation rate has no window. It is the number of entries carried by
all output data beats of a job of 32 full tiles, divided by the cycles from
the handshake of its first output data beat to that of its last, both
counted. The loading and sorting of the first tile come before its first
output beat and are not counted.

Job start is the ``SQ_TAIL`` write that makes the descriptor visible to an
idle block, and the first output write is the job's first output AW
handshake. Idle means ``STATUS.BUSY`` clear.

.. list-table::
   :header-rows: 1

   * - Target
     - Value
   * - Steady-state merge rate, random 8-byte keys, 4,096 runs, 64-byte entries, a steady-state window of at least 200,000 entries (a job of at least 250,000)
     - at least 0.99 entries per cycle
   * - Job start to first output write
     - at most 24,000 cycles
   * - Run formation over 32 tiles
     - at least 0.85 entries per cycle
   * - Fatal error to idle with checkpoint written
     - at most 4,096 cycles after the last outstanding AXI response or its time-out

Tree timing
-----------

These figures are internal to the merge tree. The tree's bound checker
asserts them and the formal build proves them at its depth. The
register-file tables of the product build add no cycle to them. The formal
build has no register-file tables, so that case is checked in simulation
only.

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Requests accepted per cycle by each cell, for any sequence of channels
     - 1
   * - Refill round trip in cells 1 to 7: a request that cell k+1 admits in cycle t gives an entry that cell k can read in cycle t + 4 (t + 7 when cell k+1 is the leaf cell)
     - 4 cycles
   * - Root output latency: a root request in cycle t, with both root heads present and no retry pending, gives its entry at the tree output in cycle t + 3
     - 3 cycles

When every key of a job lies below channel 0 of deep cell k, the root rate is
bounded by

.. code-block:: text

   r(k) = min(1, 2 * 2**(DEEP_LEVELS + 1 - k) / (WINDOW + 1))

entries per cycle, where ``WINDOW`` is the stall predictor window (9 in the
product build). r(k) is the predictor's ceiling. It assumes that every
boundary channel always has a request waiting, which random winners do not
give, so the rate that depth-8 FIFOs allow under the predictor's rule is
lower. That rate, d(k), comes from the cycle model of the cells between k and
the boundary (``dv/unit/tree/deep_rate_bound.py``, derivation in
``doc/tree.rst``) with the latencies of the table above, and
``test-tree-deep-rate`` checks every deep cell k against d(k) less 0.01.

.. list-table::
   :header-rows: 1

   * - Cell k (product build)
     - r(k)
     - d(k), ``make test-tree-deep-rate``
   * - 1 to 5
     - 1
     - 0.9984 to 1.0000
   * - 6
     - 0.8
     - 0.7123
   * - 7
     - 0.4
     - 0.3752
