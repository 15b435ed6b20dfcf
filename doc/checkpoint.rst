Checkpoint and resume
=====================

The checkpoint manager (``ibs_ckpt`` in ``rtl/ckpt``) keeps, for every run of
the current job, how many entries are committed to the output and how many
are covered by the input totals. When a job stops early, the job engine asks
it to write these counts with a header to the checkpoint area. The memory
format is in the interface specification.

Commit queue
------------

The write manager passes every line it accepts for output to the manager
(``ckpt_line``), with the run and entry offset of each entry, the entry count
and the normalized key of the line's last entry. It marks the end of each
output burst (``ckpt_close``) and pulses ``ckpt_commit`` for each burst whose
B response is ``OKAY``, in issue order, until the first burst that fails or
times out. The lines wait in the commit queue (``ibs_ckpt_queue``, built on
an ``ibs_ram_fifo`` of 1,024 words) until their burst is committed. A burst that is never committed
leaves its lines in the queue, and they are dropped at the next job start.

Each queue word holds one line in two SECDED codewords (entries, and count,
burst end and key). The codewords are registered ahead of the queue RAM, so a
line is written one cycle after ``ckpt_line``, and its word is corrected on
its way to the drain stage.

Committed and arrived counts
----------------------------

Both tables hold 4,096 counts of 32 bits as 256 lines of 16 lanes. Each lane
is its own ``ibs_ram_1r1w`` of 256 words of 39 bits (32 data bits and 7 SECDED
check bits), so every lane can be written at its own line in the same cycle.
Run r is in lane ``r mod 16`` of line ``r / 16``.

A lane (``ibs_ckpt_lane``) contains its encoder, its RAM, its decoder and its
own copy of the read request register. The table (``ibs_ckpt_table``) adds
the output register of the whole line and the OR of the lane error flags, so
a line is read three cycles after the request.

The committed count of a run is the offset of its last committed entry plus
one, so the drain writes the count directly and never reads the table. The
drain takes one queue word per cycle. An entry that a later entry of the same
run overwrites within the word is skipped, and entries of different runs in
the same lane are written in separate cycles. A word therefore drains in one
cycle unless two of its runs share a lane.

The arrived-count table is written from ``ibs_arrive_if``, one lane per pulse,
with the new length of the run's counted prefix. Both tables are cleared by a
sweep of 256 cycles after reset and after every job flush, during which
``ckpt_idle`` is low, so the next job cannot start before the tables are
zero.

The table RAMs are at the paths below, below ``ibs_top``. A testbench can flip
bits in the simulation model (``g_model.mem``) to plant errors. The data bits
of a lane word are bits 31 to 0, the Hamming bits 37 to 32 and the overall
parity bit 38.

.. list-table::
   :header-rows: 1

   * - RAM
     - Path
     - Word
   * - Committed counts, lane l
     - ``u_ckpt.u_committed.g_lane[l].u_lane.u_ram.g_model.mem[line]``
     - 39 bits, run ``16 x line + l``
   * - Arrived counts, lane l
     - ``u_ckpt.u_arrived.g_lane[l].u_lane.u_ram.g_model.mem[line]``
     - 39 bits, run ``16 x line + l``
   * - Commit queue
     - ``u_ckpt.u_commit.u_queue.u_ram.g_model.mem[slot]``
     - Entries codeword (177 bits) above the line codeword (145 bits)

The commit queue is a show-ahead FIFO, so up to two words wait in registers
ahead of the RAM. To plant one uncorrectable queue word from a top-level
testbench, wait until ``u_ckpt.u_commit.u_queue.ram_count`` is at least 2 and
flip two bits of the entries codeword (bits 321 to 145) in slot
``(u_ckpt.u_commit.u_queue.rd_ptr + 1) mod 1,024``. That word is still in the
RAM and drains after its burst's B response. The job then stops with
``CKPT_ECC`` (run 0) and writes the checkpoint cleared.

Writing the checkpoint
----------------------

The job engine asks for a checkpoint after a drain, once every unit is idle,
for a job that started and whose run table had no bad entry. It asks for a
cleared checkpoint when the end-of-job count or checksum check fails, and
for a merge that fails after its run-table read has begun but before its
start (job engine page, Job sequence). Such a merge has committed nothing,
and its totals, pair and counts are those of a merge stopped right after its
start. Its drain waits for this manager's own 256-cycle sweep but not for the
longer sweeps of the other units. The manager then works through these
steps:

1. It drains the commit queue until every committed burst has reached the
   committed-count table.
2. It writes the header as one 4-beat burst at ``ckpt_addr``.
3. It reads both tables at one line per cycle and writes them as 128 bursts
   of 4 beats, committed counts first.
4. It waits for the B response of every burst and reports ``write_done``.

The header's totals are the write manager's acknowledged ``out_count`` and
``out_sum`` and the read scheduler's ``in_count`` and ``in_sum``. The last
committed pair is the key and run of the last entry of the last committed
burst. A cleared checkpoint keeps the descriptor copy, the magic and flag [0]
and writes every other field and count as 0.

Checkpoint bursts go out through the job engine's record port, on the write
manager's current ID, which is never a retired one.
The record flag [0] and ``CKPT_INFO.WRITTEN`` are set when every burst had an
``OKAY`` response and every table word could be read. ``CKPT_WRITTEN`` counts
these checkpoints.

Errors
------

A corrected word in the queue or in a table raises ``ckpt_corr``, and an
uncorrectable word raises ``ckpt_uncorr``. An uncorrectable queue word is
reported as ``CKPT_ECC`` with run 0, which stops the job, and the checkpoint is
then written cleared because the committed counts are no longer known. An
uncorrectable table word is reported as ``CKPT_ECC`` with the first run of
its line. The table is read only while a checkpoint is written, when the job
has already stopped, so the report is counted but the record keeps the first
fault. The manager then rewrites header beat 1 with flag [0] clear after the
tables, so a resume rejects the checkpoint with ``CKPT_BAD``.

Budget
------

The checkpoint must be written, and the block idle, within 4,096 cycles of the
last outstanding AXI response. ``CKPT_CYCLES`` holds the time of the last
stopped job, counted from its last read or write response at the ports before the
checkpoint to the B response of its completion record. A response that never
comes is replaced by its time-out, so a withheld B or R counts from the cycle in
which its burst timed out.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Drain a full commit queue of 2,048 entries (one lane per entry at worst)
     - 2,048
   * - Header and count lines (4 + 512 beats)
     - 516
   * - B response of the last checkpoint burst (memory model latency)
     - 500
   * - Error and completion records and their B response
     - about 560
   * - Total
     - about 3,600

The table has no row for the table sweeps that follow a flush (about 4,100
cycles), because a job that fails before its start does not wait for them. It
drains once its control reads have returned and the read scheduler, the write
manager and the checkpoint manager are idle. Its commit queue is empty, so
only the rows after the first apply. A job that started did so only after
these sweeps had ended.

A run formation also starts a sweep at ``job.start``, in which the run former
announces the leaves that no tile reaches, one lane per cycle over both tree
halves (4,096 lanes at ``LEVELS`` 12). ``job.stop`` ends that sweep, so the
drain of a stopped run formation does not wait for it either.

``make test-top-ckpt_budget_preempt`` preempts a job of 16-byte entries while
128 output bursts await their B responses and 128 read bursts their ``RLAST``.
The testbench releases the held B responses with the preempt, and the 2,048
entries of those bursts are committed within 128 cycles. The target measures
823 cycles (``CKPT_CYCLES`` 825) and prints the phases below at the write
port, each counted from the response the budget starts at, which is the last
``RLAST``.

.. list-table::
   :header-rows: 1

   * - Phase at the ports
     - Cycles
   * - ``CTRL`` write of the preempt
     - -503
   * - 128 output B responses
     - -499 to -372
   * - Last ``RLAST``
     - 0
   * - Header AW, W, B
     - 193, 195 to 198, 248
   * - 64 committed-count bursts, AW and W
     - 200 to 452, 202 to 457
   * - 64 arrived-count bursts, AW and W, last B
     - 456 to 708, 458 to 713, 763
   * - Completion record AW, W, B
     - 771, 773, 823

The header AW comes 696 cycles after the preempt and 565 cycles after the
last output B. That distance holds the commit-queue drain of the 2,048
committed entries. The 512 count beats go out in 512 consecutive cycles, one
4-beat burst every 4 cycles, because the write manager loads the AW of the
next record while the beats of the one before are still waiting for W. No
error record is written, because a preempted job is not failed.
``CKPT_INFO.WRITING`` is not sampled, so the ports do not show where the drain
ends and the header write begins.

Loading a checkpoint
--------------------

A resume job (``ibs_job_resume`` in ``rtl/job``, driven by the job engine)
reads the whole checkpoint image at ``src_addr`` as one stream of control
reads: the header, the committed counts and then the arrived counts. The
descriptor copy goes into the engine's descriptor register, the header fields
are kept for ``job.seed``, and each count line is written into its table of
the checkpoint manager (``load_we``), so the tables already hold the loaded
counts when the job starts. While the lines pass, the committed counts are
summed over three register stages and every count of a run at or beyond
``num_runs`` is flagged.

The descriptor copy is then checked as a new descriptor. The magic, flag [0],
the copy and the committed sum are judged together (``CKPT_BAD``). The run
table is walked once without loading any run, so a bad entry gives
``RUN_BAD``, and each run's counts are read from the tables and compared with
its length. The loads of this walk end at the count lookup. When the job
stops during the walk, the load that waits for its counts is dropped, so no
chunk of the job is read. Only when this walk passes does the job start. The
run table is then walked again, and each run load carries
``first = committed[r]`` and ``arrived = arrived[r]``.

Counts are looked up one table line at a time. The read data of both tables
is held while the next runs fall in the same line, so a line costs one read of
two cycles and its 16 runs then pass at one per cycle.

A resume whose descriptor passes its own check and that ends before
``job.start`` writes no checkpoint, and its records carry flag [1]. This also
holds when it is stopped during its descriptor read or while the units sweep
their tables. The job engine page (Resume sequence) gives the exact rule. The
flush sweep clears the loaded counts.

.. list-table::
   :header-rows: 1

   * - Signal
     - Meaning
   * - ``load_we``, ``load_arrived``, ``load_line``, ``load_data``
     - One count line of a loaded checkpoint into the committed or arrived table
   * - ``lookup_re``, ``lookup_line``
     - Read one line of both tables while the writer is idle
   * - ``lookup_valid``, ``lookup_rline``, ``lookup_committed``, ``lookup_arrived``
     - The line read, held until the next read

At ``job.start`` the manager takes the last committed pair from ``job.seed``,
so a resumed job stopped before its first commit writes the loaded pair again.

Run formation
-------------

A run-formation job checkpoints the last fully committed tile boundary
(``tiles_done``) with the input and output totals at that boundary. Per-run
committed counts cannot describe a partly merged tile, because a leaf holds
sorted keys of a tile rather than a run in memory. A resume forms the tile
after the boundary again from its start.

``ibs_job_runform`` counts a tile as committed once every output burst up to
its end has an ``OKAY`` response, and it keeps the output and input totals at
that boundary. It takes the output sum from the write manager's
``out_sum_settled``, because the high word of ``job.out_sum`` lands a cycle
after ``job.out_count`` and the next burst can retire in that cycle. The job engine passes them to the manager with ``tiles_done``
(``tile_out_count``, ``tile_out_sum``, ``tile_in_count``, ``tile_in_sum``),
and the header takes them in place of the running totals when the job is a
run formation. The commit queue counts the entries it drains and keeps the
key of the last entry before each tile boundary (``tile_key``). A line never
straddles two tiles, so a boundary always falls at the end of a queue word.
The header's last pair is that key, with the tile index ``tiles_done - 1`` as
its run. The count tables are still read to pace the beats, but their data is
replaced. Every committed and arrived count is written as the tile's length
for tiles below ``tiles_done`` and as 0 above, and an uncorrectable table word
neither clears flag [0] nor raises ``CKPT_ECC`` in a run-formation job.

A resume loads the image like a merge checkpoint. Instead of walking a run
table, ``ibs_job_resume`` judges the values below, and the resume fails with
``CKPT_BAD`` when any of them is wrong.

.. list-table::
   :header-rows: 1

   * - Value
     - Must equal
   * - Committed and arrived count of tile t
     - The tile's length (8,192, or the rest of ``num_entries`` for the last tile) below ``tiles_done``, 0 at and above it
   * - ``tiles_done``
     - At most the tile count ``ceil(num_entries / 8,192)``
   * - ``out_count``
     - The sum of the committed counts, as for a merge checkpoint
   * - ``in_count``
     - ``out_count``
   * - ``in_sum``
     - ``out_sum``

Input and output totals must match because the entries below a tile boundary
have been read and written exactly once, and a checkpoint is taken only at a
boundary. The descriptor copy must pass the run-formation descriptor check,
which limits ``num_entries`` to the 4,096 tiles that the count tables hold.
The job then starts as a run formation from ``job.seed``. ``RF_STATUS.ACTIVE``
is set once the resumed job runs, and the tile field counts on from the
checkpoint's ``tiles_done``. The run former
starts at tile ``tiles_done``, the write manager continues the output after
the boundary, the read scheduler and ``ibs_job_runform`` continue the totals
from the header, and the run table is written whole at the end.

A preempt or abort whose ``CTRL`` write completes two or more cycles after
the last output B is ignored, so it cannot stop the run-table write. A
run-table burst that fails ends the job with ``WR_RESP`` once every tile is
committed, and the job still writes its checkpoint, with ``tiles_done``
equal to the tile count. A resume of it forms no tile and writes the whole run
table again.

Layout
------

The manager is laid out as three units of ``syn/units.mk``. The lanes of a
count table are modules of their own because at ``LEVELS=8`` a table of 16
lines is held in flip-flops and is too large for one layout unit. It holds
about 62,400 cells in ``make synth SYN_TOP=ibs_ckpt_lint SYN_PARAMS="LEVELS 8"
SYN_EXTRA=dv/unit/ckpt/ibs_ckpt_lint.sv``. The ``ckpt_lane`` unit is one lane
and stands for all 32 lanes of both tables. The ``ckpt_queue`` unit is the
commit queue. The ``ckpt_ctrl`` unit is ``ibs_ckpt_ctrl``, which holds the
rest of the manager's logic: the table write select and sweep, the registered
arrived-count updates, the writer with its header, its 8-line beat buffer and
its burst counters, and the fault and event reports. It has plain ports, so
``ibs_ckpt`` contains only the queue, the two tables, this module and their
wiring, and no unit is laid out twice.

The output register of each table (``ibs_ckpt_table``), with the line number
and the OR of the lane flags, is in no unit and is not laid out.

.. list-table:: Checkpoint layout units at ``LEVELS=8`` before placement
   :header-rows: 1

   * - Unit
     - Cells
     - Flip-flops
     - Macros
     - Worst setup slack
   * - ``ckpt_lane``
     - 3,756
     - 668
     - 0
     - 979.9 ps
   * - ``ckpt_queue``
     - 18,174
     - 2,348
     - 48
     - 544.8 ps
   * - ``ckpt_ctrl``
     - 33,288
     - 5,087
     - 0
     - 311.7 ps

The rows come from ``make synth SYN_TOP=ibs_ckpt_lane SYN_PARAMS="LINES 16
COUNT_W 32" JOBS=2``, ``make synth SYN_TOP=ibs_ckpt_queue SYN_PARAMS="LEVELS
8 LANES 16 OWED_W 10" JOBS=2`` and ``make synth SYN_TOP=ibs_ckpt_ctrl
SYN_PARAMS="LEVELS 8 LANES 16 OWED_W 10" SYN_LEVELS=8 JOBS=2``. In
``ckpt_ctrl`` the beat buffer (``u_beats``) holds 21,874 of the cells and
4,109 of the flip-flops. Its worst path runs from the ``commit_offset`` port
through the increment to the ``committed_wdata`` port, and its worst register
path, with 1,746.7 ps of slack, from ``bursts_total`` to ``write_ok``.

Verification
------------

``make test-ckpt`` runs the unit testbench ``dv/unit/ckpt/tb_ckpt.sv`` with
the bound checker ``dv/checkers/ibs_ckpt_chk.sv``. A reference model in the
testbench applies each committed burst's entries and compares the whole
written image (header, 4,096 committed and 4,096 arrived counts) with it.

.. list-table::
   :header-rows: 1

   * - Case
     - Checks
   * - Commit order and B error
     - 60 random bursts over 64 runs, commits interleaved with pushes, then 15 bursts left uncommitted as after a failed B response
   * - Burst closed at the end of the stream
     - The final burst closed without a line
   * - Drain rate
     - 64 bursts of lines with four lanes each, at least two entries per drain cycle, and the table beats at one per cycle on the record port while it is ready (``MEASURE ckpt_drain_entries_per_cycle``, ``MEASURE ckpt_table_beat_cycles``, 512 cycles for 512 beats)
   * - Lane conflicts
     - Runs sharing a lane and entries overwritten within a line
   * - Cleared checkpoint
     - Every count, total and pair zero, flag [0] set
   * - Burst error
     - A checkpoint burst with an error response gives no ``write_ok`` and no ``ckpt_written``
   * - SECDED
     - One flipped bit in a committed-count word and in two queue words is corrected, two flipped bits in an arrived-count word give ``CKPT_ECC`` with run 192 and flag [0] clear, and two in a queue word give ``CKPT_ECC`` with run 0 and a cleared checkpoint
   * - Reset in mid-write
     - Reset after 100 table beats, then the sweep and a clean checkpoint
   * - Run formation
     - Two tiles and part of a third committed, a resumed job with no new tile (the key comes from the seed), a short last tile ending at ``num_entries``, and a cleared run-formation checkpoint: tile counts, ``tiles_done``, totals and the last pair
