Read scheduler
==============

``ibs_read_sched`` turns run loads, forecast picks and control reads into
AXI4 read bursts, takes a payload line for each beat of a chunk burst from
the staging pool, routes every R beat to its line and key half, and keeps the
input entry count and checksum. It sits between the job engine, the staging
buffer and the ``m_axi_rd_*`` port. The RTL is in ``rtl/read`` and the file
list is ``rtl/read.f``.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ibs_read_sched``
     - Wiring and ``rd_idle``
   * - ``ibs_read_issue``
     - Loads, the urgent queue of first chunks, forecast picks and their credits, fetch state and the issue pipeline
   * - ``ibs_read_ar``
     - The urgent and picked AR queues and the AR stage
   * - ``ibs_read_ids``
     - ARID pool
   * - ``ibs_read_tags``
     - Wiring of the burst tags
   * - ``ibs_read_tag_state``
     - Tag allocation, the busy, last-beat and orphan marks, and the predecessor check of a new chunk
   * - ``ibs_read_tag_chain``
     - The chunk order within a run, the park marks and the attempt counts, with their reads at commit and at the end of an attempt
   * - ``ibs_read_tag_fields``
     - The run, ARID and open mark of every tag, with the predecessor run read and the timeout sweep read
   * - ``ibs_read_pick``
     - Lowest free slot of a mask, shared by the ARID pool and the burst tags
   * - ``ibs_read_split``
     - Read of a flop table over two registered stages of at most 64 entries each
   * - ``ibs_read_beats``
     - Wiring of the beat path and the sums
   * - ``ibs_read_route``
     - R beat routing and the beat FIFO
   * - ``ibs_read_sums``
     - Per-lane CRC-64 and the per-burst partial sums
   * - ``ibs_read_finish``
     - Wiring of the commit, the timeout sweep and the reports
   * - ``ibs_read_commit``
     - Commit, retry and zero-chunk queues, commit in chunk order, input totals
   * - ``ibs_read_fifo``
     - The commit and retry queues, 256 tags each, read over two stages
   * - ``ibs_read_timer``
     - Timeout sweep over the burst tags
   * - ``ibs_read_report``
     - Fault priority, error records and counter events
   * - ``ibs_read_ctrl``
     - Control reads for the job engine

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Default
     - Meaning
   * - ``LEVELS``
     - 12
     - Run index width. The unit holds state for ``2**LEVELS`` runs.
   * - ``ID_COUNT``
     - 128
     - ARIDs in the pool. Only the proof build lowers it (to 4).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Use
   * - ``job``
     - ``ibs_job_if.rd``
     - ``start``, ``stop``, ``flush``, ``cfg``, ``seed`` in, ``rd_idle``, ``in_count`` and ``in_sum`` out
   * - ``ctrl``
     - ``ibs_ctrl_rd_if.rd``
     - Control reads for the job engine, up to ``CTRL_TAGS`` (16) outstanding
   * - ``load``
     - ``ibs_run_load_if.rd``
     - One run-table entry per run, in run order
   * - ``refill``
     - ``ibs_refill_if.rd``
     - Urgent chunk requests from staging in, dropped requests (``drop_valid``, ``drop_run``) out
   * - ``pick``
     - ``ibs_pick_if.rd``
     - Credits for free pick-ahead slots out, forecast picks in
   * - ``alloc``
     - ``ibs_alloc_if.rd``
     - Free payload lines offered by staging, and the lines taken
   * - ``beat``
     - ``ibs_beat_if.rd``
     - R beats of chunk bursts, with run, half, beat number, seed marks, payload line and the lane of the beat's last entry
   * - ``chunk``
     - ``ibs_chunk_if.rd``
     - Chunk visibility, in chunk order within each run, with the chunk number
   * - ``arrive``
     - ``ibs_arrive_if.rd``
     - New counted prefix of a run, one pulse per chunk added to the input totals
   * - ``err``
     - ``ibs_err_if.src``
     - Fatal faults, unit ``UNIT_READ``
   * - ``evt``
     - output
     - ``rd_retry``, ``rd_slverr``, ``rd_decerr``, ``rd_timeout``, ``rd_stray``, ``rd_beat``, ``state_corr``, ``state_uncorr``
   * - ``m_axi_rd_ar*``, ``m_axi_rd_r*``
     - AXI4 read manager
     - AR and R channels only

Normal operation
----------------

Each load writes the run's fetch state (base, length, arrived count, next
chunk, first slot and the tag of the run's latest burst) into a SECDED
protected RAM and queues an urgent request for the run's first chunk. A
request names only a run. The issue pipeline registers the picked request,
reads the fetch state, takes the run's next chunk, writes the state back
through a register and passes the burst to the AR stage, so every request
fetches exactly one chunk and a chunk always lands in half
``chunk mod 2``. A pick for a run with no chunk left is dropped, and
``refill.drop_valid`` names its run to staging, which has counted it in its
admission count. A run with no entry to merge (``first == length``) gets one
chunk event with count 0 and ``last`` set, and no read.

Requests are served in this order:

1. the urgent queue, which holds first chunks (with a resumed run's seed
   read) in load order. Each run has at most one entry, so the queue holds
   ``2**LEVELS`` entries in ``ibs_ram_fifo``, each with a parity bit. A
   resumed run that needs a seed-only read keeps its entry at the head for
   one more request, which then fetches the first chunk.
2. forecast picks from staging, which the read scheduler pulls by credit
   once the urgent queue is empty and every first chunk of the job has been
   issued. No second chunk therefore goes ahead of a first chunk.

The urgent queue never fills, which the bound checker asserts. Every chunk
after a run's first comes as a pick, including the chunk of a run that holds
no line. Staging serves such runs in forecast order and admits them without
the room check (``doc/staging.rst``).

Pick-ahead
----------

The pick-ahead holds up to four chunk bursts between the request and the AR
handshake: requests in the issue pipeline and bursts in the two AR queues. A
request enters it only when it has room and ``alloc.count`` covers a chunk for
it and for every request ahead of it in the pipeline. The pipeline's last
stage takes the lines, so every burst in the AR queues holds its lines, and an
ARID returned on ``RLAST`` goes to a waiting burst in the next cycle. A pick
that arrives while the picked queue is empty and the pipeline can take it
enters in its own cycle.

While the urgent queue is empty and every first chunk has been issued, the
read scheduler pulses ``pick.credit`` for each pick-ahead slot that is neither
taken nor promised. Staging answers each credit with at most one pick, which
waits in a four-entry queue until it enters the pick-ahead. Credits out and
picks waiting count as taken slots, so the picks always find room. Staging and
the read scheduler both drop their credits at ``job.start`` and ``flush``. A
pick that comes during ``stop`` is counted and dropped.

A pick for a run with no chunk left is dropped in the pipeline and named on
``refill.drop_valid``, so staging takes its charge back.

A burst is 1, 2 or 4 beats (``ARLEN`` 0, 1 or 3) at ``base + chunk x 64 x
beats``. A run's last chunk and a resumed run's first chunk can be short. The
burst is still a full chunk, and the slots outside the run are not counted.

The issue pipeline's last stage takes one payload line from ``alloc`` for
every beat that carries an entry to merge, a slot at or after the run's first
entry and before its length. Beats of the missing entries of a short last
chunk, of the entries before ``first`` and of the seed entry get no line, and
a seed-only burst gets none. The lines are written into the burst's ID-table
entry with the rest of it, so every attempt of a retried burst writes the
same lines, and no AR is presented before its lines are taken. A request
enters the pipeline only while ``alloc.count`` is at least four lines for it
and for every request already in the pipeline. Each beat leaves with its
line (``beat.line_valid`` and ``beat.line``) and ``beat.last_lane``, the lane
of its last entry within the run, whose key returns the line.

Every chunk burst holds a burst tag from issue to commit. A tag indexes the
ID table (run, half, entry offset, slot limits, seed marks, address, attempt
count, issue time and the attempt's partial count and CRC sum). There are
twice as many tags as ARIDs. An issued burst waits for an ARID in one of two
AR queues. Bursts issued from the urgent queue (first chunks and seed reads)
go into the urgent AR queue, which the AR stage serves first,
so an urgent burst never waits behind picked ones for an ARID. Order among the
AR stage's sources is chunk retries, control reads, urgent bursts and picked
bursts.

The ARID is taken when the AR is loaded and is returned in the cycle of the
burst's ``RLAST`` handshake. The lowest free ARID is picked one cycle ahead
into a register. When no candidate is held, an ARID returned by ``RLAST``
goes straight into the AR register, so it is presented on ``ARID`` again in
the next cycle. This return path is the only logic fed by the R inputs that
does not start at a flop (``RID`` selects one of 128 outstanding bits). From
the handshake on, the beat carries its burst's tag, control and stale marks,
beat count and error marks down the beat pipeline, because the ARID may
already belong to a new burst.

A beat of a stale ID never reaches staging, so it never writes a payload line
that the next job may own.

R beats are registered before the ID-table lookup, so ``RREADY`` depends only
on the room left in a six-entry beat FIFO. ``RREADY`` is low during reset
and rises at the first clock edge after it. The beat path reads and corrects the ID-table entry of the
beat's tag and queues the beat for staging. The beat FIFO stalls only while
staging holds ``beat.ready`` low. After a beat leaves on ``beat``, the
CRC-64 of each counted entry is formed and added to the tag's partial sum.
The 32- and 64-byte CRCs take two stages. The first forms one XOR tree per
16-byte lane, and the second combines the lanes with the CRC of an all-zero
entry, which is valid because the CRC is affine in its data. The sum restarts
at beat 0 of every attempt.

An attempt that ends at an all-``OKAY`` ``RLAST`` is committed. Its count and
sum are added to ``in_count`` and ``in_sum`` and its chunk event is sent with
``number`` set to the chunk's index within the run. A chunk that adds at least
one entry also pulses ``arrive`` in the same cycle, with ``count`` set to the
new length of the run's counted prefix (4 x chunk + the chunk's last slot + 1).
A chunk whose predecessor in the same run has not been committed yet is parked
and follows the predecessor one cycle later. A chunk event is therefore never
sent before the chunk's last beat has gone out on ``beat``, and the input
totals always cover an exact prefix of every run. ``job.start`` loads
``in_count`` and ``in_sum`` from ``job.seed``, which is zero except on resume.

Control reads use the same ARID pool and retry rule. Each accepted request
takes one of 16 slots, in request order, and ``req_ready`` stays high while a
slot is free. A slot holds the request, its ``req_tag``, the attempt count,
the ARID and the time of the AR handshake. Slots waiting for an AR are offered
to the AR stage lowest first, after chunk retries and ahead of new chunks, so
the reads can go out in any order. Their beats are written to a buffer of 16 x
4 lines (``ibs_ram_1r1w``, 64 x 512) at slot and beat number. The oldest slot
is returned on ``ctrl.rsp_*`` once its final attempt has ended with every beat
``OKAY``, one beat per cycle with ``rsp_tag`` on every beat. The next slot
follows in the next cycle if it is also complete.

Resume and reload
-----------------

A load with ``first`` > 0 and ``first`` < ``length`` also reads entry
``first - 1``, which only seeds the run's input-order check. The beat that
carries it has ``beat.seed`` set and ``beat.seed_slot`` = (``first`` - 1) mod 4.
When ``first`` is not a multiple of 4, the seed lies in the run's first chunk
and its beat is an ordinary beat of that burst. Otherwise the run's urgent
entry is served twice. The first request reads chunk ``first / 4 - 1`` as a
seed-only burst,
whose beats all have ``beat.seed_only`` set and are not written to staging.
It counts nothing, sends no chunk event and no ``arrive`` pulse, and the run's
first chunk is chained behind it, so that chunk becomes visible only after
the seed burst has completed with every beat ``OKAY``. A retried seed burst
delivers its seed beat again. A failed attempt's seed beat can hold bad data,
so staging must let the last seed beat before the run's first chunk event
win. Entries below ``arrived`` are read but not counted, and the seed entry is
never counted.

Every load starts its run afresh, with new fetch state, the first chunk
urgent, chunk numbers from ``first / 4`` and no link to the chunks of the
run's previous load. A run formation job reloads a run index once its previous
load has sent its last chunk event. The count of first chunks that holds the
credits back counts only the first ``num_runs`` loads, so reloads do not
disturb it. Staging raises no refill in run formation.

ARID loop
---------

With 128 ARIDs of one 256-byte burst each, the 64-byte merge reaches 0.99
entries per cycle only if an ARID returns to the AR channel within 517
cycles, on average, of its previous AR handshake. The loop consists of these
parts.

.. list-table::
   :header-rows: 1

   * - Part
     - Cycles
     - Set by
   * - AR handshake to the first beat's handshake
     - 500
     - Memory latency
   * - First to last beat
     - 3 and up
     - Four beats, plus any wait for the R channel
   * - ``RLAST`` handshake to the ARID back in the pool
     - 0
     - Returned combinationally
   * - Pool to the next AR handshake
     - 1
     - ``ARVALID`` and ``ARID`` come from flops. The AR is loaded in the cycle of the ``RLAST`` handshake and presented in the next.

The read scheduler therefore adds one cycle to the loop, and it is the
shortest loop that keeps ``m_axi_rd_ar*`` registered. The rest of the loop is
the memory's. ``RREADY`` stays high in steady state, because the beat FIFO
drains at one beat per cycle whenever staging takes beats. Any further time is
spent with the ARID in the pool, waiting for a chunk request.

The bound checker ``dv/checkers/ibs_perf_chk.sv`` measures the loop at the
top level over the steady-state window of every job of 50,000 entries or
more, together with a count of the idle root cycles by cause and the share of
refills that staging requests with their leaf already empty. A refill counts
as requested when it joins the forecast tree. The figures below were
measured by ``make test-top-perf-64b``, ``make test-top-perf-16b`` and
``make test-top-perf-32b``.

.. list-table::
   :header-rows: 1

   * - Figure
     - 64-byte entries
     - 16-byte entries
     - 32-byte entries
   * - ARID loop, AR handshake to the next AR handshake of the same ID
     - 512.1 cycles mean, 549 max
     - 501.7 cycles mean, 1,634 max
     - 502.6 cycles mean, 960 max
   * - AR handshake to ``RLAST`` handshake
     - 511.0 cycles
     - 500.0 cycles
     - 501.0 cycles
   * - ``RLAST`` handshake to the next AR handshake of the same ID
     - 1.1 cycles
     - 1.7 cycles
     - 1.6 cycles
   * - ARIDs between AR and ``RLAST``
     - 128.0 mean
     - 127.8 mean
     - 127.8 mean
   * - Window cycles with every ARID taken
     - 99.2%
     - 96.7%
     - 96.4%
   * - Window cycles with an ARID free and no burst waiting for it
     - 0.6%
     - 2.3%
     - 2.6%
   * - Refills requested with the leaf already empty, whole job
     - 13.6%
     - 9.5%
     - 9.3%
   * - Root idle with no ARID free
     - 0.58%
     - 0.20%
     - 0.20%
   * - Root idle with a leaf's refill on the bus
     - 0.00%
     - 0.00%
     - 0.00%
   * - Merge rate over the steady-state window
     - 0.9942
     - 0.9980
     - 0.9980
   * - Merge rate over the whole output
     - 0.9618
     - 0.9650
     - 0.9643
   * - Job start (the ``SQ_TAIL`` write) to the first output write
     - 21,993 cycles
     - 21,542 cycles
     - 21,516 cycles

The ARID loop is within its 517-cycle budget at every entry size, and an
ARID that returns is reused within two cycles on average. At 64 bytes the
read side runs at its limit. Every ARID is taken in 99.2% of the window, and
a burst takes 511.0 cycles from AR to ``RLAST`` against 503 without waiting.
At 16 and 32 bytes an ARID is free with no burst waiting for it in 2.3% and
2.6% of the window, because the loop from a credit to a burst in the AR queue
is long against four slots, and the ARIDs still carry more than the root
takes. Because the chunks of dry runs are picked in forecast order like every
other chunk, the ARIDs go to the runs that the merge needs first, and every
entry size meets 0.99.

Run formation loads every leaf with one chunk per tile, and the read
scheduler takes a leaf's next load whatever the state of its previous one,
because every load starts its run afresh. It accepts at most one load every
two cycles, because the load and the issue write-back share the fetch-state
write port. The checker also reports the load port and the reload of every
leaf. The figures below are from ``make test-top-rf-perf-64b``, which forms 32
tiles of 64-byte entries.

.. list-table::
   :header-rows: 1

   * - Figure
     - Run formation, 64-byte entries
   * - ARID loop, AR handshake to the next AR handshake of the same ID
     - 544.3 cycles mean, 1,049 max
   * - AR handshake to ``RLAST`` handshake
     - 511.8 cycles
   * - ``RLAST`` handshake to the next AR handshake of the same ID
     - 32.5 cycles
   * - ARIDs between AR and ``RLAST``
     - 120.6 mean
   * - Window cycles with every ARID taken
     - 88.5%
   * - Window cycles with an ARID free and no chunk burst waiting
     - 10.0%
   * - Load handshake to AR handshake
     - 454.6 cycles mean, 512 max
   * - Window cycles with a load offered and not taken
     - 18.3%
   * - Of these, cycles with the run's previous load not yet finished
     - 0
   * - Last chunk event of a leaf's load to the handshake of its next load
     - 16,461.6 cycles mean, 16,405 min
   * - Root idle with no free ARID
     - 0.0%
   * - Root idle with a leaf empty and its load in flight
     - 5.5%
   * - Root idle on a predictor hold
     - 0.4%
   * - Run-formation rate over the whole output
     - 0.9350 entries per cycle

No rule of the read scheduler holds a reload back. While a tile is loaded,
every ARID is taken and the load port backs up behind the AR stage, which is
the ceiling of 128 bursts of four entries per loop of about 512 cycles. At
that ceiling the 2,048 loads of a tile take about 8,200 cycles (16 loops),
close to the 8,192 cycles that the root needs for a tile at one entry per
cycle. In the rest of the window the ARIDs wait for loads, because a leaf is
loaded again only after the tile two places back has left the root. The
root causes of this checker are those of a merge. In run formation the run
former's own checker splits the idle root cycles into waits for the tile to
be placed and waits for the tree (``doc/run_former.rst``).

Errors
------

.. list-table::
   :header-rows: 1

   * - Fault
     - Action
     - Report
   * - ``SLVERR`` on any beat, first or second attempt
     - The attempt is discarded and the burst reissued with a fresh ARID
     - ``rd_slverr``, then ``rd_retry`` at the reissue
   * - Third ``SLVERR``
     - The job ends
     - ``ERR_RD_SLVERR`` with run and offset, ``rd_slverr``
   * - ``DECERR`` on any beat
     - The job ends
     - ``ERR_RD_DECERR`` with run and offset, ``rd_decerr``
   * - No ``RLAST`` within ``cfg.timeout`` cycles of the AR handshake
     - The ARID becomes stale. Its late beats are dropped and the ARID returns on its ``RLAST``
     - ``ERR_RD_TIMEOUT`` with run and offset, ``rd_timeout``
   * - R beat whose ARID is not outstanding or is stale
     - The beat is dropped
     - ``rd_stray``
   * - Single-bit error in the fetch state or the ID table
     - Corrected
     - ``state_corr``
   * - Uncorrectable fetch state, ID-table entry, partial sum, issue time or queue entry
     - The request or burst is dropped and the job ends
     - ``ERR_STATE_ECC`` with the run, ``state_uncorr``

The offset of a read fault is ``chunk x 4 + first slot``, and ``first - 1``
for a seed-only burst. A failed control
read reports run 0 and offset 0 and returns one response with ``rsp_err`` and
``rsp_last`` in its place in request order. Chunk bursts are timed by a sweep
that reads an even and an odd tag every cycle and passes over all 256 tags in
128 cycles, so a timeout is reported within ``TIMEOUT + 256`` cycles of the AR
handshake. A tag whose timeout has been reported is marked, and the sweep
passes over it until its next AR, so every attempt is reported at most once.
Control reads have their own sweep over the 16 slots and are reported within
``TIMEOUT + 20`` cycles. The descriptor read is timed like every other
control read, because the job engine loads ``cfg.timeout`` from ``TIMEOUT``
when it raises that read and keeps it to the end of the job. A burst is timed
only between its AR handshake and its ``RLAST``, so the time it waits for
``ARREADY`` or an ARID never counts. A ``TIMEOUT`` of 0 turns the check off.

Once a fault has been reported, no further chunk is committed until the next
``start`` or ``flush``. A chunk issued after its predecessor has failed for
good is not chained to it, and committing it would break the chunk order.

Planting a fetch-state fault
----------------------------

A testbench can end a job with ``STATE_ECC`` by flipping two bits of a
run's fetch-state word in the RAM model. In the top-level testbench the word
of run ``R`` is

::

   tb_top.u_dut.u_read_sched.u_issue.u_state.g_model.mem[R]

The word is 151 bits wide. Bits 141 to 0 hold the data fields of
``fetch_state_t`` in declaration order from the top (``line`` in bits 141 to
100, down to ``prev_tag`` in bits 7 to 0), bits 149 to 142 the Hamming check
bits and bit 150 the overall parity. Any two bits can be flipped (the unit
testbench flips bits 3 and 77). The word is written by the run's load and
then rewritten by every request for the run four cycles after it is read. A
flip made between
that read and the write-back is lost, so flip the word right after the
load's write. That is the first rising edge after ``job.start`` at which
``u_issue.u_state.we`` is high with ``u_issue.u_state.waddr`` equal to
``R``. The first request of the run (its seed-only read or its first chunk)
then reads the bad word and the job ends with ``ERR_STATE_ECC``, unit 2, run
``R`` and offset 0, with one ``state_uncorr`` event. An uncorrectable word is
never written back, so every later request for the run reports it again
until the run is loaded anew.

The RAM model exists only in simulation builds, because the layout build
(``IBS_ASAP7``) maps the word onto macros. The product has no switch for
this fault.

Stop, flush and reset
---------------------

While ``job.stop`` is high, no new AR is presented, queued requests, loads
and refills are dropped, and R beats are still accepted. Control reads that
are waiting for an AR are returned with ``rsp_err`` and no fault is reported.
A control read already on the bus completes, and a ``SLVERR`` on it is not
retried. An AR already on the
bus stays until ``ARREADY``. ``rd_idle`` rises once no non-stale burst is
outstanding and nothing is queued. A chunk parked behind a failed
predecessor does not hold ``rd_idle`` low, and neither does an R beat that
is dropped as stray, because it changes no job state.

``job.flush`` drops all job state. You should raise it only while
``rd_idle`` is high. Any burst still on the bus at that point becomes stale.
Stale ARIDs survive ``flush`` and return to the pool on their own ``RLAST``.
``job.start`` clears the input totals and the request queues.

``rst_n`` clears every queue, table valid bit and ARID. No RAM is cleared,
so no sweep is needed and ``rd_idle`` rises one cycle after reset. A
response that arrives after reset carries an ARID that is not outstanding and
is dropped as stray.

Memories
--------

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Protection
   * - Fetch state
     - ``2**LEVELS`` x 152
     - SECDED (143 data bits)
   * - Normal request queue
     - ``2**(LEVELS+1)`` x (``LEVELS`` + 1)
     - Parity
   * - ID table, two read copies
     - 256 x 173
     - SECDED (164 data bits, four 15-bit payload lines and their valid bits included)
   * - Partial sums, two read copies
     - 256 x 68
     - Parity
   * - Issue times, even and odd tags
     - 2 x 128 x 34
     - Parity
   * - Control read beats
     - 64 x 512
     - None

Flop tables
-----------

The per-tag and per-ARID state is held in flip-flops. Every table with more
than 64 entries is read over two registered stages by ``ibs_read_split``. The
first stage reads each group of 64 entries at the low index bits into a
register, and the second stage picks one group with the high bits. The index
of every read below is known a cycle before the value is needed, so the
split adds no cycle to any path.

.. list-table::
   :header-rows: 1

   * - Table
     - Entries x bits
     - Read for
     - First stage, index from
   * - Busy mark and run of each tag
     - 256 x 13
     - Chaining a burst to its predecessor at the last issue stage, and the run of a timed-out tag
     - The corrected fetch state (``prev_tag``), or the sweep row
   * - Successor tag, successor valid and done marks, park mark
     - 256 x 11
     - Commit and chained commit
     - The first lookup stage of ``ibs_read_commit``
   * - Predecessor tag, orphan mark, pending predecessor, attempt count
     - 256 x 12
     - End of an attempt
     - The last stage before the partial sum is written
   * - Open mark, ARID and expired mark of each tag
     - 256 x 9
     - Timeout sweep
     - The sweep row
   * - Tag, beat count, error marks, stale and control marks of each ARID
     - 128 x 14
     - Every R beat
     - ``RID`` at the handshake

A table that is written in the cycle of its first stage is read in one of two
ways. Either the first stage reads the table's next value, or each write of
that cycle compares its index with the read index and replaces the registered
value after the second stage. The ARID table needs neither, because a beat
uses the entry as it stands in the cycle of its handshake, before the beat's
own update.

The commit and retry queues of ``ibs_read_commit`` hold up to 256 tags each.
Each is an ``ibs_read_fifo``, a flop table that ``ibs_read_split`` reads into
a four-word show-ahead buffer. A push goes straight into the buffer while no
older tag is stored in the table or on its way out of it. A queue that never
holds more than four tags therefore has the timing of a flop FIFO, and a
deeper queue still gives one tag per cycle. The idle term of the commit uses
the queue's ``drained`` output, because ``empty`` only covers the buffer.

A chunk that finishes before its predecessor is committed is parked, and its
done mark is also set at the predecessor's tag, which the predecessor tag
table gives. The commit reads this mark with the successor and starts the
chained lookup in the next cycle. A predecessor that fails for good or is
dropped at ``stop`` frees its tag while the successor still names it, so the
mark can reach the wrong burst. A chained lookup therefore commits only if
the chunk's own park mark is set. The park mark stays set until the tag is
taken again.

One select stays above 64:1. The ARID of an ``RLAST`` handshake returns to
the pool in the same cycle (see ARID loop), so ``RID`` selects its outstanding
bit out of 128 before any register. The select is one bit wide and lies on
the only path from the R inputs that does not start at a flop. Registering
``RID`` first would add a cycle to every ARID loop.

No table holds more than 4,096 bits, so none would map onto a macro, and
packing several into one word is not possible either. Every table is written
at several indexes in one cycle by different events (issue, link, AR, commit
and the end of an attempt), and the ASAP7 macros have one write port with no
mask.

Timing
------

The read scheduler is synthesized at full size through a wrapper with plain
ports, ``dv/unit/read/ibs_read_sched_flat.sv``::

   make synth SYN_TOP=ibs_read_sched_flat SYN_PARAMS="LEVELS 12" \
     SYN_EXTRA=dv/unit/read/ibs_read_sched_flat.sv

A run with ``JOBS=2`` on the RTL with the commit and retry queues in
``ibs_read_fifo`` gives the figures below. The netlist has 246,418 cells, 29,530
flip-flops and 158 macros (34,892.1 um\ :sup:`2` of cells and 43,112.8
um\ :sup:`2` of macros). The slack is the setup slack at the WC corner
before placement, with the port budgets of ``syn/ibs.sdc``.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Depth (cells)
   * - Worst register path (``u_issue.name_run`` to the read enable of an urgent queue macro)
     - 449.6
     - 12
   * - Worst port path (``m_axi_rd_rid`` to a slot state register of ``u_ctrl``)
     - 367.0
     - 25
   * - First read stage of the commit or retry queue (``rd_ptr`` through the 64:1 select to ``u_read.part``)
     - 1,695.8
     - 10
   * - Second read stage (``u_read.group_q`` through the 4:1 select to the show-ahead buffer)
     - 1,708.2
     - 9
   * - Commit queue head to the lookup register (``u_commit_q`` to ``commit_early``)
     - 1,346.8
     - 10
   * - Port into a queue table (``job_stop`` to a table entry enable)
     - 830.2
     - 16
   * - Failing endpoints
     - 0 of 40,261 timed
     - \-

The first two rows come from the synthesis report. The queue rows were read
from the same netlist with OpenSTA ``report_checks``, and their depth counts
the gates between the registers.

``make elab-read`` elaborates the same wrapper with the options of
``make elab-units`` and prints the widest select, which is 7 bits, the RID
lookup of the outstanding mask. Each queue is read through four 64:1 selects
(6 bits) into registers and one 4:1 select after them. The elaboration of the
RTL before the change also gave 7 bits, because it kept the two flop FIFOs
as memories, which synthesis then built from flip-flops with a 256:1 read
select.

The figures below were measured before the pulled request path replaced the
normal request queue, and they have not been measured again.
The figures are the setup slack at the WC corner before placement, with the
port budgets of ``syn/ibs.sdc`` (``doc/implementation.rst``). The netlist
has 180,098 cells and 75,175 um\ :sup:`2`. The path figures other than the
worst ones were read from the same netlist with OpenSTA ``report_checks``.

.. list-table::
   :header-rows: 1

   * - Path
     - Slack (ps)
     - Depth (cells)
   * - RID to the ARID pool and the AR stage (``m_axi_rd_rid`` to ``u_ids.is_ctrl``)
     - 546.2
     - \-
   * - Urgent queue to the next register (``u_urgent.count`` to ``second_ready``)
     - 831.3
     - \-
   * - Into the urgent queue (``name_run`` to ``u_urgent.count``)
     - 552.7
     - \-
   * - Request register to the fetch-state read address of all 96 macros
     - 1,242.9
     - 0
   * - Worst register path (refill hold to the normal request queue macros)
     - 133.3
     - 4
   * - Worst port path (``job_cfg`` to ``u_ids.stale``, timeout compare)
     - 144.4
     - 29
   * - Failing endpoints
     - 0 of 37,578 timed
     - \-

The fetch-state RAM is 96 ``fakeregfile_128x64`` macros, and every address
bit drives the pins of all 96 through one net that synthesis does not
buffer. The request register and the write-port register of
``ibs_read_issue`` therefore drive these nets straight from flops. Without
them the select logic sat in front of the unbuffered nets, which then failed
by up to 1,478.5 ps in the same flow. The RID path is the only path from the R
inputs that does not start at a flop, and it keeps 546.2 ps with the 667 ps
input delay.

The burst tag table is also synthesized alone::

   make synth SYN_TOP=ibs_read_tags SYN_PARAMS="LEVELS 12 TAGS 256"

The netlist has 76,842 cells, 11,798 flip-flops and no macro. The worst
register path keeps 1,605.8 ps (9 cells, from the group register of the
orphan read to the next attempt count), and the worst port path keeps
862.1 ps (15 cells, from ``name_tag`` to a first-stage register of the
sweep's run read). Before the tables were read over two stages, the same run
gave 60,310 cells and 9,225 flip-flops, and its worst path was the 20-cell
port path from ``commit_tag`` through the successor and park reads to
``commit_succ_parked``, with 5.0 ps.

Verification
------------

``make test-read`` builds the unit testbench in ``dv/unit/read`` with the
bound checker ``dv/checkers/ibs_read_chk.sv`` and runs it once for every seed
in ``READ_SEEDS`` (1, 2 and 3 by default). Every run starts from random flop
and RAM contents (``+verilator+rand+reset+2`` with ``+verilator+seed`` set to
the seed), and the seed also changes the stimulus. The testbench has its own AXI
read subordinate (random latency, random R interleaving and gaps, ``SLVERR``,
``DECERR``, a burst that never answers, stray beats) and a staging sink
(random ``beat.ready``, refills after random delays). The subordinate's
latency is the distance between the AR handshake and the first beat's
handshake. The bench checks every chunk against memory, the chunk events in
chunk order with their slot counts and numbers, every seed beat (run, slot,
beat, ``seed_only`` and, for the last one before the run's first chunk event,
its data), every ``arrive`` pulse against the run's arrived count and length,
the input totals against a bitwise CRC-64/XZ computed in the bench, and every
control response against memory, its tag and the request order. The bench
also binds ``dv/unit/read/ibs_read_tags_chk.sv`` into the burst tag table. It
checks every two-stage read against a direct read of the table in the cycle
the value is used.

.. list-table::
   :header-rows: 1

   * - Case
     - Check
   * - Random run tables, lengths 0 to 40, 16-, 32- and 64-byte entries
     - Data, chunk events, ``in_count`` and ``in_sum``
   * - Resume tables with nonzero ``first`` and ``arrived`` and seeded totals
     - Short first chunks, counts from ``arrived`` and ``job.seed`` only
   * - Resume tables with ``first`` 0, 1, 4, 5, 7, 8, ``length - 1`` and ``length``, each entry size
     - Seed beats in the first chunk and seed-only bursts, counted prefixes
   * - ``SLVERR`` on two attempts of a seed-only burst, on one attempt of another, and on two attempts of a first chunk holding the seed
     - Five reissues, seeds good before the first chunk, totals unchanged
   * - 12 of 40 runs loaded again after their last chunk event, some with ``first`` 4
     - Reloaded runs start afresh, chunk numbers, seeds, totals and prefixes
   * - ``SLVERR`` on one and on two attempts
     - Totals unchanged, three reissues counted
   * - ``SLVERR`` on three attempts, ``DECERR``
     - Error with run and offset
   * - 64 pipelined control reads of 1 to 4 beats, 13 of them retried
     - Data, tags and request order, 19 reissues, no error
   * - A burst that never answers
     - Timeout within the bound, late beats dropped as stray, no ARID reissued before its ``RLAST``, next job with ``TIMEOUT`` set correct
   * - A control read that never answers
     - One ``ERR_RD_TIMEOUT`` within the bound, later control reads and a job with ``TIMEOUT`` set correct
   * - Stray beats, reset in mid-traffic, a beat and a control read waiting as reset ends
     - Strays counted and ``rd_idle`` kept high while idle, control read good at the reset ``TIMEOUT``, next job correct
   * - Single and double flips in the fetch state
     - Corrected and counted, or ``ERR_STATE_ECC`` with the run
   * - Double flip planted right after the load of a resumed run with a seed-only read
     - ``ERR_STATE_ECC`` with the run and offset 0, counted
   * - Run table, 256 control reads of 4 beats, 500-cycle latency
     - At most 10,000 cycles
   * - Beat rate, 1,024 runs of 64-byte entries, 500-cycle latency, oldest ready burst first and random per-beat interleaving
     - At least 0.99 beats per cycle in both, ``RREADY`` never low in the window

The figures are printed as ``MEASURE`` lines, and the range shown covers
seeds 1 to 3 (``make test-read``).

.. list-table::
   :header-rows: 1

   * - ``MEASURE`` name
     - Figure
     - Target
     - Measured
   * - ``read_beat_rate``
     - Beats per cycle, oldest ready burst first
     - at least 0.99
     - 1.000
   * - ``read_beat_rate_interleaved``
     - Beats per cycle, each beat from a random ready burst
     - at least 0.99
     - 0.9902 to 0.9921
   * - ``read_ctrl_table_cycles``
     - Cycles for 1,024 beats of control reads
     - at most 10,000
     - 8,300

Random per-beat interleaving stretches every burst over several cycles, so
each ARID returns later. The margin is thin: before a pick that finds the
picked queue empty was taken in its own cycle, seed 2 measured 0.9892 and
failed. Over the window the bench also prints the mean time
from AR to ``RLAST`` (511 cycles oldest first, 514 to 516 interleaved) and
from ``RLAST`` to the next AR with the same ID (1 cycle), and it fails if
that mean exceeds 1.05 cycles or ``RREADY`` is low in the window. ``RREADY``
was never low, and the interleaved rate is limited only by the time the
subordinate takes to finish each burst.

``make test-read-fifo`` runs a testbench of ``ibs_read_fifo`` alone, with
256 entries of 8 bits, once for every seed in ``READ_SEEDS``. It compares
every head with a queue model under random push and pop rates and checks that
``drained`` is set exactly when the model is empty. While the queue has held
at most four words since it was last empty, ``empty`` must match the model
in every cycle, as in a flop FIFO. It then fills the table, drains it with a
pop in every cycle that shows a head, pushes and pops in every cycle with
words stored, and resets the FIFO with words stored.

.. list-table::
   :header-rows: 1

   * - ``MEASURE`` name
     - Figure
     - Target
     - Measured
   * - ``read_fifo_drain_cycles``
     - Cycles to pop 255 stored words
     - at most 258
     - 255 to 257
   * - ``read_fifo_steady_pops``
     - Pops in 1,000 cycles of push and pop with words stored
     - 1,000
     - 1,000

``make formal-read`` runs a SymbiYosys bounded proof on the build with
``LEVELS`` = 2 and ``ID_COUNT`` = 4 (8 tags). The harness tracks every ARID
from its AR handshake to an ``RLAST`` with that ID and asserts that no AR is
presented with an outstanding ARID. All inputs are free, including
``start``, ``stop``, ``flush`` and stray R beats. The proof is a bounded
check of 24 cycles from reset. The same property runs as concurrent SVA in
the bound checker.
