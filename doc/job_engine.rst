Job engine and CSR block
========================

The job engine (``ibs_job_engine``) takes descriptors from the submission
ring, checks them, starts the other units, feeds the run table to the read
scheduler and writes the error and completion records. The CSR block
(``ibs_csr``) holds the register map of the interface specification behind
the AXI4-Lite port and passes the ring settings and commands to the engine.
You find the register offsets, fields and memory formats for driver code in
``sw/ibs_regs.h``.

The engine is split into the modules below, all in ``rtl/job``. The types
they share (descriptor, run-table entry, record and stop reason) are in
``ibs_job_pkg``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ibs_job_engine``
     - Wiring of the submodules, the descriptor capture and the CSR status
       outputs
   * - ``ibs_job_seq``
     - Job sequencer: submission ring index, descriptor fetch request, the
       job state machine and the job configuration it drives
   * - ``ibs_job_fault``
     - Error collection, the stop reason, the end-of-job compare and the stop
       timing for ``CKPT_CYCLES``
   * - ``ibs_job_desc``
     - Descriptor register and descriptor checks
   * - ``ibs_job_loader``
     - Every control read (tags and the count in flight), the run-table beat
       buffer and the run-load interface
   * - ``ibs_job_resume``
     - Checkpoint load and check, count lookup, and the selection of the
       run-load source
   * - ``ibs_job_runform``
     - Tile commits and the formed run table of a run-formation job
   * - ``ibs_job_record``
     - Record formatting, the error and completion ring indices and their
       writes
   * - ``ibs_job_rec_mux``
     - Sharing of the record port between records, checkpoint and run table

The run former and the loader each drive a run-load interface of their own,
and ``ibs_job_resume`` selects the one that serves the current job type.

Job sequence
------------

The engine runs one job at a time. While ``CTRL.ENABLE`` is set, the
submission ring holds a descriptor (``SQ_TAIL`` differs from ``SQ_HEAD``),
the read scheduler and the write manager report idle and not every write ID
is retired, it reads the 64-byte slot at ``sq_base + 64 * SQ_HEAD`` as one
control read and advances ``SQ_HEAD`` when the beat returns. ``STATUS.BUSY``
is set from that read until the job has flushed.

When the engine raises the descriptor read, it loads ``job.cfg.timeout``
from ``TIMEOUT``. The value holds until the next descriptor read, and every
read and write of the job, the descriptor read and the records included, is
timed with it. A write to ``TIMEOUT`` during a job takes effect with the next
job. Reset clears ``job.cfg`` and sets ``timeout`` to the reset value of
``TIMEOUT``.

The staging, tree, output assembler, checkpoint manager and run former clear
their tables after reset and after every flush, one entry per cycle (about
4,100 cycles for the 4,096-entry tables). The descriptor read, its check and
the first run-table reads overlap these sweeps. Every step that starts a unit
or hands it data waits until all units report idle. In the 4,096-run case
with 64-byte entries the descriptor AR is issued 6 cycles after the
doorbell (``make test-top-perf-64b``). ``README.md`` gives the first output
write of that case, counted from the doorbell.

1. The descriptor is registered and checked over two cycles.
2. A merge descriptor fills the other fields of ``job.cfg`` and the
   run-table read begins (step 3). When the start rule below holds,
   ``job.start`` pulses together with the ``job_start`` event for the CSR
   block.
3. The run table is read in bursts of up to four beats (256 bytes) with up
   to 16 reads outstanding. Each beat holds four entries, which are checked
   on arrival and placed in a 64-beat buffer. Entries leave the buffer in run
   order on the run-load interface, one per cycle from the cycle after
   ``job.start``, with ``first`` and ``arrived`` 0, so the read scheduler can
   issue each run's first chunk as soon as its entry arrives. Before the
   start the reads stop when the buffer is full.
4. The engine waits for ``job.out_done`` and compares ``in_count`` with
   ``out_count`` and ``in_sum`` with ``out_sum``.
5. The records are written and ``job.flush`` pulses.

In ``S_START`` the engine pulses ``job.start`` in the cycle after one in
which both of these hold:

* ``all_idle`` is set. It is registered from the units' idle flags, which
  are registered in the units, so it shows the read scheduler two cycles
  late.
* No control read is counted. The engine counts a control read from the
  cycle in which it raises ``req_valid`` to its ``rsp_last``.

Before the start, control reads are the only work that reaches the read
scheduler from inside the block, and nothing reaches the other units, so
every unit reports idle in the cycle of ``job.start``. An R beat whose ARID
is not outstanding or is stale is dropped in the read scheduler's first beat
stage and changes no job state, so it does not hold ``rd_idle`` low, and a
start can coincide with such a beat. The bound checkers hold the rule as
``start_when_idle`` in ``ibs_job_chk`` (read scheduler, staging, tree, output
assembler and write manager idle, ``STATUS.BUSY`` set, no stop) and in
``ibs_ckpt_chk`` (checkpoint manager idle).

A descriptor that fails its check, a failed descriptor read, an abort or
preempt before ``job.start`` and a fault of a merge before ``job.start`` all
lead to the drain state without a start. A job that started leaves the drain
once every unit reports idle. A job that never started waits only for the
read scheduler, the write manager and the checkpoint manager, because no
other unit has worked for it. Its records are therefore written while the
other units may still sweep their tables, and the flush that follows
restarts those sweeps.

A merge that fails in ``S_START`` after its run-table read has begun (a
failed or timed-out run-table read, or a report on an ``err_*`` port) writes
a cleared checkpoint after the drain. The records carry the fault, flag [0]
when the checkpoint was written, and totals of 0. A bad run-table entry
still writes no checkpoint. A cleared checkpoint holds the descriptor copy,
the magic and flag [0], with every total, pair and count 0. A merge stopped
in the cycle after its start writes the same image, so the record and the
checkpoint of such a job do not depend on how long the sweeps took.

A resumed merge reads its run table again from its first ``S_START`` cycle.
If it fails after that read has begun, it is still started once the start
rule holds and stopped in the next cycle, so its checkpoint carries the
loaded counts. Its units finished their sweeps before the checkpoint load, so
this wait ends once the control reads in flight have returned. A resume that
fails before that read has begun drains without a start and writes no
checkpoint. A resumed run formation reads no run table in ``S_START``, so
this holds for every fault it meets there. An abort or preempt in
``S_START`` also ends a job of any type without a start or a checkpoint. A
run-formation descriptor starts the run former only at ``job.start``.

Run-table fetch
---------------

Every control read, the descriptor read included, carries a tag from a
4-bit counter that advances by one per request and is not cleared between
jobs. The engine counts each read from the cycle it raises ``req_valid`` to
its ``rsp_last`` and raises a new one only while fewer than 16 are counted.
Because the read scheduler returns reads in request order, a tag is issued
again only after the read that last carried it has returned. A new run-table burst can be raised in the
cycle in which the previous request is accepted.

The beat buffer is an ``ibs_ram_1r1w`` of 64 words of four checked entries.
A burst is issued only when the beats already buffered plus the beats of
every burst in flight leave room for all of its beats, so the buffer never
overflows and a beat is never refused. The read port output register holds
the head beat, and the next word is read in the cycle in which the head
leaves. With a 500-cycle read latency, a 4,096-run table is loaded in about
16 round trips instead of 256.

Resume sequence
---------------

A resume descriptor that passes its own check is not started at once. In the
first ``S_DECIDE`` cycle the engine marks the job as a resume (``resume_job``)
and records its ``tag``, ``opcode``, ``src_addr`` and ``ckpt_addr``. Once
every unit is idle (the checkpoint load writes the checkpoint manager's count
tables, so it must not overlap their sweep), it moves through three more
states before ``job.start``.

.. list-table::
   :header-rows: 1

   * - State
     - Work
   * - ``S_LOAD``
     - The loader reads the checkpoint image at ``src_addr`` as raw beats (no run-table parsing), and ``ibs_job_resume`` keeps the header and writes the counts into the checkpoint manager
   * - ``S_CHECK``, ``S_DECIDE``
     - The descriptor copy is checked and fills ``job.cfg``. ``ckpt_addr`` is that of the resume descriptor.
   * - ``S_VERIFY``
     - The run table is walked and every run's counts are compared with its length, with no load sent to the read scheduler. A run-formation checkpoint has no run table, so ``S_VERIFY`` ends at once and the tile counts judged during the load decide.

Until ``S_VERIFY`` has passed, the run loads of the walk go only to the count
lookup. A load that the walk still holds when the job stops (a command, a
fault report or ``RUN_BAD``) is dropped in the drain, so the read scheduler
reads no chunk for a resume that has not passed its check.

The records of a resume carry its own ``tag`` and ``opcode``. Flag [1] and
``CKPT_INFO.STANDS`` follow ``loaded_stands`` in ``ibs_job_seq``, which is set
for a job marked as a resume in these cases, because the loaded checkpoint
then still stands:

* The job never started.
* It started, and its second run-table walk met a bad entry
  (``table_failed``). This needs the table to change after the check, and no
  checkpoint is written.
* It asked for a checkpoint of its counts (``counts_asked``), the checkpoint
  manager reported that write as failed, and the area at the resume's
  ``ckpt_addr`` lies apart from the one at its ``src_addr`` (``ckpt_apart``).

``ckpt_apart`` is set when either area, taken at the checkpoint size
(``CkptAreaBytes``), ends at or below the start of the other. An equal or
overlapping area is treated as the loaded one, so a failed write there sets
no flag. The cleared checkpoint that the engine asks for after a failed
end-of-job check (``ckpt_write_clear``) is not a write of counts, so its
failure sets no flag either. ``STANDS`` is set in the first ``S_RECORD`` cycle, ahead of
the records. The mark is decided from the returned descriptor, so this also
holds for a resume stopped while its descriptor read was in flight or while
it waited for the table sweeps. A resume descriptor that fails its
own check is never marked, so neither bit is set, also when a command stopped
the job before the check. ``CKPT_INFO.LOADING`` is set from the first
``S_LOAD`` cycle until the check passes or the job stops. ``job.seed`` holds
the header totals and last pair from ``S_VERIFY`` on and is 0 for every other
job type.

The table gives the outcome of a marked resume for each way it can end.
Stops in ``S_CHECK`` are taken in the ``S_DECIDE`` cycle that follows. The
flags of a row that writes a checkpoint hold when the checkpoint manager
reports it as written, and the last three rows give the records when it
reports the write as failed.

.. list-table::
   :header-rows: 1

   * - Where the resume ends
     - ``job.start``
     - Checkpoint written
     - Record flags
     - Record totals
   * - Stop in ``S_DECIDE`` or ``S_LOAD``, or ``CKPT_BAD`` from the header
     - no
     - none
     - [1]
     - 0
   * - Stop in ``S_VERIFY``, or ``RUN_BAD`` or ``CKPT_BAD`` from the walk
     - no
     - none
     - [1]
     - 0
   * - Command or fault report in ``S_START`` before the run-table read begins
     - no
     - none
     - [1]
     - 0
   * - Command in ``S_START`` after the run-table read has begun
     - no
     - none
     - [1]
     - 0
   * - Fault report or failed read in ``S_START`` after the run-table read has begun
     - yes
     - loaded counts
     - [0]
     - counts reached
   * - Stop in ``S_RUN``
     - yes
     - counts reached
     - [0]
     - counts reached
   * - Count or checksum mismatch in ``S_VERDICT``
     - yes
     - cleared
     - [0]
     - counts reached
   * - Failed run-table write of a resumed run formation
     - yes
     - committed tiles
     - [0]
     - counts reached
   * - ``RUN_BAD`` from the second walk, when the run table changed after the check (taken in ``S_RUN``, also for an entry read in ``S_START``)
     - yes
     - none
     - [1]
     - 0
   * - Good end
     - yes
     - none
     - none
     - final
   * - Write of loaded counts, counts reached or committed tiles reported failed, with the ``ckpt_addr`` area apart from the loaded one
     - yes
     - none
     - [1]
     - counts reached
   * - The same failure, with the ``ckpt_addr`` area equal to or overlapping the loaded one
     - yes
     - none
     - none
     - counts reached
   * - Cleared checkpoint after a mismatch in ``S_VERDICT`` reported failed
     - yes
     - none
     - none
     - counts reached

Descriptor checks
-----------------

The key columns are checked by ``ibs_key_check``. The engine itself checks
the remaining fields, as listed below. A descriptor that fails completes with
status failed, unit 1 and code ``DESC_BAD``, without ``job.start``, so no data
moves.

.. list-table::
   :header-rows: 1

   * - Opcode
     - Fields checked
   * - any
     - ``opcode`` is 1, 2 or 3
   * - merge, run formation
     - ``entry_size`` at most 2, ``num_cols`` 1 to 4, ``flags`` 0, key
       columns, ``out_addr`` and ``ckpt_addr`` 256-byte aligned and below
       2\ :sup:`48`
   * - merge
     - ``num_runs`` 1 to ``2**LEVELS``, ``src_addr`` 256-byte aligned and
       below 2\ :sup:`48`, ``num_entries`` and ``table_out_addr`` 0
   * - run formation
     - ``num_runs`` 0, ``src_addr`` aligned to four entries,
       ``table_out_addr`` 256-byte aligned, both below 2\ :sup:`48`,
       ``num_entries`` at most 2\ :sup:`2 x LEVELS + 1` (4,096 tiles of 8,192
       entries in the product), the tiles the checkpoint's count tables can
       hold
   * - resume
     - ``src_addr`` and ``ckpt_addr`` 256-byte aligned and below 2\ :sup:`48`

An opcode other than merge, run formation or resume fails the descriptor
check with ``DESC_BAD``. Every job type is built, so ``UNSUPPORTED`` is kept
only as a code of the specification.

A run-table entry fails the job with code ``RUN_BAD`` and its run index when
its base is not aligned to the chunk size (64, 128 or 256 bytes for 16-, 32-
or 64-byte entries), its base has a bit set above bit 47, its length is
2\ :sup:`30` or more, or its reserved word is not 0. The runs before it have
already been loaded, and the failing run and every later run are not.

Stopping a job
--------------

A job stops on the first of these events: a report on any ``err_*`` port
(the checkpoint manager's ``err_ckpt`` included),
a bad run-table entry, ``CTRL.ABORT`` or ``CTRL.PREEMPT``. When several
arrive in the same cycle, the lowest unit code wins, and the engine's own
events (unit 1) win over every port. Later events of the same job are
ignored by the engine, although the units still count them. Abort wins over
preempt, and an abort also pulses ``enable_clr`` so the CSR block clears
``CTRL.ENABLE``.

After a stop the engine raises ``job.stop``, stops issuing run-table reads
and loads, waits for every control read in flight to return its ``rsp_last``
and for a pending load to complete or, in a resume's check walk, to be
dropped, and waits until every unit reports idle (only the read scheduler,
the write manager and the checkpoint manager for a job that never started).
Responses that arrive after the stop are counted and otherwise ignored, so
a failed run-table read fails the job with the read scheduler's report while
the reads behind it still return. The wait lasts at least
four cycles, so every unit has seen ``job.stop`` before its idle flag is
trusted and a read scheduler report that trails a failed control read is
still recorded. ``STATUS.DRAINING`` is set during this wait.

A job that was started and had no bad run-table entry then pulses
``ckpt_write_req`` and waits for ``ckpt_write_done`` with
``CKPT_INFO.WRITING`` set. A job whose end-of-job count or checksum check
fails and a merge that fails in ``S_START`` (see Job sequence) ask for a
cleared checkpoint (``ckpt_write_clear``) in the same way.
During the checkpoint the record port carries the checkpoint manager's
bursts and their ``done`` and ``err`` go to it alone. The records follow.
``CKPT_CYCLES`` takes the cycles from the job's last R or B handshake at the
ports (``axi_response``) before the checkpoint to the completion record's
response. A read or write time-out report (``RD_TIMEOUT`` or ``WR_TIMEOUT``)
restarts the count like a response, because the drain stops waiting for that
burst when it times out.

Commands are taken from the descriptor fetch onwards and are ignored while
``job.out_done`` is high. An abort during the descriptor fetch completes the
job as aborted once the descriptor has arrived, without a start. Error
reports pass two register stages (input and choice), and ``out_done`` is
delayed by the same two stages, so an error in the cycle in which ``out_done`` rises
still fails the job.

When the descriptor read itself fails (``rsp_err``), the record carries a
tag and opcode of 0, and ``SQ_HEAD`` still advances past the slot. The fault
reported by the read scheduler is recorded. If no report arrives before the
drain ends, the record has unit 2 and code 0.

Records
-------

Records follow the layout of the interface specification. ``flags`` [0] is
set when the job wrote a checkpoint that the checkpoint manager reported as
written, and [1] is set for a resume as described under Resume sequence
(see also ``doc/checkpoint.rst``, Loading a checkpoint). The totals come from
``job.in_*`` and ``job.out_*`` when the job started. They are 0 for a job that
did not start and for a started resume that a bad run-table entry ended
(``table_failed``). Flag [1] alone does not clear them, so a started resume
whose checkpoint write failed reports the counts it reached. ``cycles``
counts from the descriptor read request to the cycle in which the record is
presented.

A job with status failed first writes its error record at
``eq_base + 64 * EQ_TAIL``. On a full error ring the record is dropped and
``eq_dropped`` pulses instead (``ERR_DROPPED`` and ``IRQ_STATUS.EQ_DROP``).
The completion record follows at ``cq_base + 64 * CQ_TAIL`` and waits with
``STATUS.CQ_FULL_WAIT`` while the completion ring is full. Aborted and
preempted jobs write only the completion record.

Each record is one beat on the record interface, and its ring tail advances
only on ``rec.done``. When the write manager reports ``rec.err`` instead, the
record is lost, the tail stays where it was and the write manager counts the
response in ``WR_ERR``. The job still completes and is counted in
``JOBS_DONE`` or ``JOBS_FAILED``.

CSR block
---------

The AXI4-Lite port holds one write and one read. AW and W are registered
separately, in either order or together, and the write takes effect in the
cycle after both are held, when no B response is waiting. A read takes
effect in the cycle after AR is held, when no R response is waiting. While
B or R is held back, one more AW, W and AR can be accepted. The READY
outputs are registers. They are low during reset and rise at the first clock
edge after it, and each is low while its AW, W or AR is held.

The following rules are not fixed by the interface specification. Your
driver can rely on them in this build.

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - Write to ``CTRL`` in the cycle the engine clears ``ENABLE`` after an abort
     - The written value of ``ENABLE`` is kept.
   * - Write to an ``RC`` counter with ``WSTRB`` 0
     - Ignored. Any other strobe clears the whole counter.
   * - Write to ``IRQ_STATUS``, ``IRQ_ENABLE`` or ``CTRL`` with ``WSTRB[0]`` clear
     - Ignored.
   * - Write to either half of a 64-bit counter
     - Both halves and the ``_HI`` holding register are cleared.
   * - ``FIRST_WRITE`` of a job without output
     - Keeps the value of the last job that wrote output.

The ``ERR_DROPPED`` counter and ``IRQ_STATUS.EQ_DROP`` count both the
engine's ``eq_dropped`` and the ``err_dropped`` event bit. ``irq`` is
registered from ``IRQ_STATUS & IRQ_ENABLE``, one cycle after the status
changes.

Verification
------------

You run the unit testbenches with ``make test-csr`` and ``make test-job``.
Both build under Verilator with assertions on and end with a ``PASS`` or
``FAIL`` line. The bound checkers
``dv/checkers/ibs_csr_chk.sv`` and ``dv/checkers/ibs_job_chk.sv`` check the
handshake rules (held VALID with stable fields, at most 16 control reads
with tags in request order, one-beat records, start only while idle, stop
held until flush) in both benches and in
the top-level testbench. ``ibs_job_chk`` also holds the resume rule above.
A record of a marked resume without ``job.start`` must carry flag [1], and
so must one that is not good and for which no checkpoint write was
requested. A record of any other job, or one that carries flag [0], must not
carry flag [1]. A started resume whose write of its counts is reported failed
must carry flag [1] alone when its own area lies apart from the loaded one,
and neither flag when the two areas share a byte. A failed cleared write
carries neither flag. The checker takes both addresses from the descriptor
read.
``CKPT_INFO.STANDS`` must equal flag [1] at every record beat and after the
flush.

.. list-table::
   :header-rows: 1

   * - Test
     - Covers
   * - ``test-csr``
     - reset value of every register and of unlisted addresses, access types
       and write masks, byte strobes, ``CTRL`` commands and the enable race,
       base and size lock while enabled or busy, ``IRQ_STATUS`` set against
       W1C, every counter against its own event bit only, clear against
       event, ``_LO``/``_HI`` snapshot across a carry, AW before W, W before
       AW, back-to-back accesses, held B and R, a read beside a write, an
       access in the first cycle after reset, a reset in mid-access and
       ``STATUS.WR_IDS_RETIRED``
   * - ``test-job``
     - merge jobs of 1, 4, 37 and 4,096 runs with every run load compared
       with the table in memory, 16 control reads outstanding in the
       4,096-run job, the table load time at a 500-cycle read latency
       (``MEASURE job_table_load_cycles``, below 10,000 cycles), 29 bad
       descriptors, both unsupported job
       types, five kinds of bad run entry, a fault on each ``err_*`` port,
       same-cycle faults, a failed descriptor read, a failed run-table
       read ahead of the start with and without reads in flight behind it
       (no start, a cleared checkpoint), the same fault during a 4,100-cycle
       table sweep at a 500-cycle read latency with the records written
       before the sweep ends (``MEASURE job_early_fault_idle_cycles``, from
       the failed response to idle), a doorbell at each of 80 cycle offsets
       after a flush so that the first run-table read meets the end of the
       table sweep, abort, preempt, both at
       once, abort after ``out_done``, abort during the descriptor fetch, no
       fetch while disabled, count and checksum mismatch, full completion
       ring, full error ring, failed record write, three descriptors behind
       one doorbell and ring wrap, ``CKPT_INFO.LOADING`` set while a resume
       loads and never in a merge, ``CKPT_CYCLES`` counted from a read
       and from a write time-out, resumed merges of 37, 16 and 300 runs with
       the counts of every load and the number of count-line reads, resumes
       stopped during the descriptor read and during the table sweeps (flag
       [1] and ``STANDS`` set, and clear for a bad resume descriptor),
       a resume with a bad reserved word in run-table entry 1 and resumes
       stopped at six points of the check walk (no run load, then a good
       resume of the same checkpoint), a 24-run resume stopped by abort and
       by preempt at every cycle from four cycles before the last beat of
       its check walk to four cycles after ``job.start``, once with every
       unit idle (``S_START`` lasts one cycle) and once with the read
       scheduler held busy into ``S_START``, staging faults raised at nine
       cycles around the first ``S_START`` cycle and a failed first
       run-table read (every record with flag [0] or flag [1], ``STANDS``
       equal to flag [1], a started resume writing its checkpoint with the
       loaded counts and seed, a resume not started writing none), 24-run
       resumes whose table gets a nonzero reserved word, a length of
       2\ :sup:`30` or a misaligned base after the check walk, in an entry
       read in ``S_START`` and in one read in ``S_RUN`` (``RUN_BAD`` with
       flag [1], totals of 0 and no checkpoint, then a good resume of the
       restored table), ``job.cfg.timeout`` after reset and
       taken at the descriptor fetch (every control read of a job timed
       with it, also when ``TIMEOUT`` changes during the job or the
       descriptor read fails), a run formation of 4,096 x 8,192 + 1
       entries (``DESC_BAD``), run-formation checkpoints with an input count
       one above the output count and with one input-sum bit changed
       (``CKPT_BAD``), ``RF_STATUS`` during a resumed run formation (``ACTIVE``,
       tiles from the checkpoint's ``tiles_done``), and no descriptor fetch
       while ``wr_ids_retired`` is high

Every record is checked field by field against a record that the testbench
builds from the descriptor, the planned totals and the expected outcome, and
``CKPT_INFO.STANDS`` against its flag [1] at every record beat and after the
flush. A run load offered while no job
is started fails the test. The
testbench stand-in for the read scheduler accepts control reads with random
``req_ready``, checks their tags and returns each read whole and in request
order after a random latency of 40 to 70 cycles. Its ``rd_idle`` is low from
the second cycle after it accepts a control read to the second cycle after
the read's last beat, as in ``ibs_read_sched``, so ``start_when_idle`` is
checked against the run-table reads. The checkpoint manager
stand-in keeps the count lines that a resume loads and answers each count
lookup two cycles later. The other stand-ins accept
loads and records with random
backpressure, and keep the read scheduler busy for a few cycles after each
flush.
