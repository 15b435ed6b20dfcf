Output side
===========

The output side turns the entries leaving the merge tree into AXI4 write
bursts. Three units sit in a chain: the output assembler (``ibs_out_asm``)
fetches each entry's payload and packs lines, the integrity checker
(``ibs_integrity``) sums and order-checks every line on its way through, and
the write manager (``ibs_write_mgr``) buffers whole bursts and drives the
``m_axi_wr_*`` port. Lines pass between them on ``ibs_wr_stream_if``. The
sources are listed in ``rtl/out.f``, and the integrity checker also needs
``rtl/keynorm.f``.

Output assembler
----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``job``
     - ``ibs_job_if.out``
     - ``start``, ``stop``, ``flush``, ``cfg.esz``, ``cfg.opcode`` in, ``out_idle`` out
   * - ``load``
     - ``ibs_run_load_if.monitor``
     - Run loads of merge and resume jobs, whose ``first`` starts each run's offset count
   * - ``tree``
     - ``ibs_tree_out_if.out``
     - One ``req`` pulse per credit, entries with their key, payload tag, ``eot`` and ``bad``, and the ``fin`` entry in
   * - ``pay``
     - ``ibs_payload_rd_if.out``
     - One payload read per entry, with the line, the position in it, the line return, and the entry's run and offset
   * - ``line``
     - ``ibs_wr_stream_if.src``
     - Packed lines and the end-of-stream transfer
   * - ``err``
     - ``ibs_err_if.src``
     - ``OFFSET_ECC`` faults of the count table
   * - ``evt``
     - ``evt_t``
     - ``out_entry``, one pulse per entry taken from the tree

The assembler holds 32 credits, each worth one entry. It sends one ``req``
pulse per cycle while it has a credit and gets the credits back when the line
that holds the entries leaves on ``line`` (the ``fin`` entry comes back with
the end-of-stream transfer). Every granted entry therefore has a place in the
32-line FIFO in front of ``line``, so backpressure never stalls the pipeline
itself. 32 credits cover the tree's output latency, the payload read and the
packing, so a ready sink sees one entry per cycle for every entry size.

A tree entry is registered, and its run's word in the count table is read in
the same cycle. In the next cycle the word is decoded and registered. In the
cycle after that the word gives the entry's offset within its run, and the
offset plus one is chosen for the write back. The payload read is issued
one cycle later with ``req_line`` and ``req_pos`` from the entry's payload
tag, ``req_free`` from the tag's ``last`` flag, and the entry's run and
offset. The line comes back ``PAYLOAD_RD_LAT`` cycles later, is registered,
and the entry is cut out of it: lane ``pos`` for 16-byte entries, half
``pos`` for 32-byte entries and the whole line for 64-byte entries. The entry
is then written into the open line at the next free position. Its run index
goes into ``runs`` and its offset into ``offsets``, both at the same
position. The line's ``key`` is the tree key of the last entry placed, and
``eot`` is set when that entry carries the tile-end flag.

A full line is held until the next entry or the ``fin`` entry arrives, so that
the assembler knows whether it is the final line. It then enters the FIFO
with ``last`` set on the fourth line of a burst. The ``fin`` entry closes the
open line with ``last`` set and with ``strb`` clearing the bytes past its last
entry, so the final burst can be short. One cycle later an ``eos`` transfer
with no data follows. A job without entries sends only the ``eos`` transfer.
An entry whose payload line came back with ``rsp_err`` marks its line ``bad``.

**Tree parity and key slot faults.** The tree sets ``bad`` on every entry
from its first ``TREE_PARITY`` or ``KEY_ECC`` report of the job on. A cell
pushes an entry that failed its parity check on to the root, and its payload
tag can name a line that it does not hold, even a free one. An uncorrectable
key slot spoils the entry's payload tag as well as its key, because staging
stores the tag under the same code. Such an entry issues no payload read,
so it returns no line to the pool, and it marks its line ``bad``, so the write
manager writes neither it nor any later entry. Its place in the line and its
offset are still counted, and the lines of the job that are not returned come
back with the next ``job.start``. The assembler also takes no entry while
``job.stop`` is high. ``test-out-asm`` presents an uncorrectable key slot
entry, with the tag of a later entry's line, in the cycle in which
``job.stop`` rises.

**Entry offsets.** The count table has ``2**LEVELS`` words in
``ibs_ram_1r1w``, one per run, each holding the count of the run's entries
read so far and one tile bit (31 bits), with a SECDED code of 7 bits above
them. A write is registered and encoded in the cycle after it is chosen, and
it lands at the end of that cycle. The read of an entry is made two cycles
before its write is chosen, so it misses the writes chosen in the three cycles
before its own. Those three writes are kept unencoded beside the table, the
newest one for the entry's run replaces the stored word, and entries of one
run can follow each other in every cycle. Their run compares are made in the
decode cycle and registered. In a merge or resume job every run load taken on
``load`` writes the load's ``first`` (``committed[r]`` on resume, 0 otherwise)
into the run's word. The root cannot present an entry before every run has a
head, so all loads of a job come before its first entry, and
``ibs_out_count_chk`` asserts both this and that a load never meets an entry's
count write. The offsets are what the integrity checker reports for
output-order faults, what staging reports for payload faults, and what the
checkpoint manager turns into committed counts.

In run formation the loads are ignored. A leaf serves tiles t, t + 2 and so
on, so every word also records bit 1 of the tile number at the root when it
was written, and a word written in another tile pair reads as 0. A leaf's
entries in one tile therefore have offsets 0 to 3, counted in output order,
which matches how read faults of run formation count within a leaf's chunk.
The tile number is the count of ``eot`` entries taken in the job.

Reset and ``job.flush`` start a sweep that writes 0 to every word, one per
cycle over ``2**LEVELS`` cycles, and ``out_idle`` stays low until it ends.
The code of an all-zero word is zero, so the swept words read clean.
The integrity checker sweeps its own table over the same cycles, so no job
starts later because of it.

In run formation every tile except the last holds 8,192 entries, a multiple
of four, and a resumed run-formation job restarts at a tile boundary. A tile
end therefore always closes its line, and ``eot`` on a line means that its
last entry ends a tile. The bound checker asserts that no entry is placed
behind a tile end in the same line.

**Count table code.** The stored word is checked only when no write in flight
replaced it. A word with a single-bit error gives the corrected count, and the
write back stores the count with a fresh code. The assembler pulses
``count_fixed`` for it, which the ``OFFSET_CORR`` register counts. A word
with an uncorrectable error ends the job with unit 5 (output assembler), code
``OFFSET_ECC``, the entry's run, and offset 0xFFFFFFFF, because the count
cannot be trusted. The entry's line leaves ``bad``, so the write manager
issues neither its burst nor any later one, and no wrong offset reaches a
committed count. The write back stores the uncorrected count plus one, so
later entries of the run carry wrong offsets and no further fault, and their
lines are never issued either.

With ``job.stop`` high the assembler sends no more requests, drops entries
that still arrive and clears the open line. Every entry already taken from
the tree still issues its payload read, so its line is returned. Lines
already in the FIFO still drain, and ``out_idle`` rises once the pipeline and
the FIFO are empty. ``job.flush`` clears the FIFO and every pipeline stage.

Integrity checker
-----------------

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``job``
     - ``ibs_job_if.monitor``
     - ``start``, ``flush``, ``cfg.opcode``, ``cfg.esz``, ``cfg.cols``, ``cfg.num_cols``, ``seed.last_valid``, ``seed.last_key``, ``seed.last_run``
   * - ``in``, ``out``
     - ``ibs_wr_stream_if.snk``, ``.src``
     - Lines in from the assembler and out to the write manager
   * - ``pop``
     - ``ibs_pop_if.chk``
     - Every key popped by the leaf cell, with its entry offset
   * - ``seed``
     - ``ibs_seed_if.chk``
     - Seed keys of resumed runs from staging
   * - ``err``
     - ``ibs_err_if.src``
     - ``IN_ORDER``, ``OUT_ORDER``, ``ORDER_ECC`` and ``OUT_ECC`` faults
   * - ``evt``
     - ``evt_t``
     - ``in_order``, ``out_order``, ``order_corr``, ``out_corr``

The checker contains four submodules with plain ports and little logic
around them. ``ibs_integrity_out`` (``u_out``) holds the line pipeline, the
checksums and the output-order compare. ``ibs_key_norm`` (``u_norm4``)
derives the keys again, ``ibs_integrity_in`` (``u_in``) checks input order,
and ``ibs_out_ecc_fifo`` (``u_fifo``) is the output FIFO. ``ibs_integrity``
itself builds the FIFO word, handles the FIFO head's corrections and merges
the fault reports.

Lines pass through a six-stage pipeline that never stalls, followed by a
16-line FIFO with SECDED (see Output buffer codes). ``in.ready`` is high
while fewer than 16 lines are held in the pipeline and the FIFO together, so the FIFO can never overflow. Every field
leaves unchanged except ``sum``, ``key`` and ``bad``. The pipeline is a packed
array of flops, because each stage is read in every cycle and must not be
mapped to a memory.

**Checksum.** Each entry's CRC-64/XZ is computed in the first stage (four
16-byte, two 32-byte or one 64-byte ``ibs_crc64``, chosen by the entry size),
and the CRCs of the ``count`` entries present are added over two further
stages. The result is ``sum`` on the outgoing line.

**Output order.** The keys are derived again from the payload by
one four-lane ``ibs_key_norm``, whose lanes start at the entries of a line
of any entry size, as they do in staging. Three cycles later each entry's (key, run) pair is compared with the pair before it,
which for the first entry of a line is the last entry of the previous line.
The 144-bit compare is split into two 72-bit halves over two stages. A pair
below its predecessor marks the line ``bad``, pulses ``out_order`` and reports
``OUT_ORDER`` with the run and the entry offset (from ``offsets``) of the first
faulty entry in the line, so a line with several faults counts once. Equal
pairs are in order. The re-derived key of the line's last entry replaces
``key`` on the outgoing line, and the checkpoint manager keeps it as the last
committed pair.

The first entry of a job has no predecessor, except in a resumed merge job,
where ``job.seed.last_valid`` makes the last committed pair
(``seed.last_key``, ``seed.last_run``) its predecessor. In run formation
(``OP_RUNFORM``) the predecessor is forgotten after every line with ``eot``,
so each tile is checked on its own, and the committed pair of a resumed
run-formation job is not used, because such a job restarts at a tile
boundary. Lines that arrive already marked ``bad`` are passed on without an
order check, because their payload cannot be trusted.

**Input order.** The input-order check (``ibs_integrity_in``) compares every
pop with the previous key of the same run. The last key of every run is kept
in a table of ``2**LEVELS`` words of 141 bits in ``ibs_ram_1r1w``, each a key
with its (141,132) SECDED code. A run that has not popped in this job holds
key 0, which no key is below, so no valid bit per run is needed. The pop
pipeline works as follows.

.. list-table::
   :header-rows: 1

   * - Cycle after the pop
     - Work
   * - 1
     - Pop registered, table read issued, seed queue searched
   * - 2
     - Word returned and corrected, predecessor selected (a queued seed, the table write chosen in cycle 1, the write held in the table's write register in cycle 1 or the corrected word, in that order), the pop's own key chosen as the table write
   * - 3
     - Key compared with the predecessor in two 66-bit halves
   * - 4
     - Fault registered, reported on ``err`` one cycle later

Both table ports are registered next to the macros, so a write lands at the
end of the cycle after it is chosen. The read of a pop therefore misses the
two writes chosen in the cycle before its read and in its read cycle, and
both are forwarded, whether they came from a pop or a seed. A single-bit error
in the word is corrected and pulses ``order_corr`` (counted in ``ORDER_CORR``)
when the pop uses the table word rather than a forwarded key, in merge jobs
only. The pop rewrites the word in any case. An uncorrectable word reports ``ORDER_ECC`` with the run and the
pop's entry offset, and no order compare is made for that pop. A key below its
predecessor pulses ``in_order`` and reports ``IN_ORDER`` with the run and the
entry offset from ``pop.offset``. Equal keys are in order. Both checks are off
in run formation, but pops still write the table.

**Clearing.** Reset and ``job.flush`` start a sweep that writes key 0 with its
code (an all-zero word) to every table word, one per cycle, over ``2**LEVELS``
cycles. Staging runs a sweep of the same length from the same events and keeps
``stg_idle`` low until it ends, so the next ``job.start`` always finds the
table clear. The bound checker asserts this.

**Seeds.** A resumed run with ``committed[r] > 0`` gets its seed key (the key
of entry ``committed[r] - 1``) from staging on ``seed``. Seeds are registered
and then wait in an eight-entry queue, which writes its oldest seed into the
table in every cycle without a pop write. A pop whose run has a queued seed
takes the seed as its predecessor and invalidates the queue entry, so a seed
that has not reached the table yet still counts and is never written over a
later key. A burst retried after ``SLVERR`` sends its seed again, and a failed
attempt's seed can hold bad data. A new seed therefore invalidates any queued
seed of the same run, and a queued seed takes precedence over a seed written
in the read cycle, so the last seed sent for a run is the one its first pop
sees. ``seed.ready`` is high while the queue holds fewer than three
seeds, which leaves room for the five seeds that can be on their way from
staging's normalizer.

A seed must reach the checker no later than the cycle of its run's first pop.
The queue search in the cycle after the pop sees a seed registered in that
cycle, and a later seed would be written over the pop's key. The RTL keeps
every seed inside this bound, because each step of the seed's path has a
fixed latency:

#. The read scheduler transfers the seed beat no later than the last beat of
   the run's first chunk and sends that chunk's event no earlier, as the
   beat interface requires.
#. Staging takes the seed beat only while ``seed.ready`` is high and drives
   ``seed.valid`` exactly ``KEYNORM_LAT`` cycles later, without any stall.
#. Staging forwards the chunk event to ``keys.avail`` exactly
   ``KEYNORM_LAT + 2`` cycles later, two cycles after the seed.
#. The leaf cell can pop a key of the run only after ``avail`` has
   announced it, so the seed reaches the checker at least one cycle before
   the earliest possible first pop.

``ibs_staging_chk`` asserts the fixed latencies of steps 2 and 3.
``ibs_integrity_chk`` asserts the bound itself: it marks every run that has
popped in the job and fails on a seed for a marked run, so any top-level
test with a resumed job checks the whole path.

When both checks fault in the same cycle, only the input-order fault is
reported on ``err``. Both events still pulse.

Write manager
-------------

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``job``
     - ``ibs_job_if.wr``
     - ``start``, ``stop``, ``flush``, ``cfg.out_addr``, ``cfg.timeout`` in, ``wr_idle``, ``wr_ids_retired``, ``out_done``, ``out_count``, ``out_sum`` out
   * - ``stream``
     - ``ibs_wr_stream_if.snk``
     - Checked lines from the integrity checker
   * - ``rec``
     - ``ibs_rec_wr_if.wr``
     - Record and checkpoint bursts
   * - ``err``
     - ``ibs_err_if.src``
     - ``WR_RESP`` and ``WR_TIMEOUT`` faults of output bursts, ``OUT_ECC``
   * - ``evt``
     - ``evt_t``
     - ``wr_err``, ``wr_timeout``, ``wr_stray``, ``first_aw``, ``out_corr``
   * - ``m_axi_wr_*``
     - ports
     - AW, W and B channels

**Bursts.** Each accepted line is written into a 32-line data FIFO with
SECDED, together with the run and offset of its first entry, and its count
and sum are added to the open burst. A line with
``last`` (or an ``eos`` after an unterminated burst) closes the burst and puts
its length, entry count, sum and the run and offset of its first entry into a
16-entry burst queue. Only a closed burst can be issued, so an AW always finds
its whole burst in the buffer.

**AW.** Between bursts the AW register takes a record first and otherwise the
next closed output burst. An output burst gets ``AWADDR`` = ``out_addr`` plus
256 bytes per burst issued in this job and ``AWLEN`` = lines minus one. A
record gets ``rec.addr`` and ``rec.beats - 1``. Both go out on the current
write ID (see below). Every AW uses ``AWSIZE`` 6, ``INCR``, ``AWCACHE``
4'b0011 and ``AWPROT`` 0. An AW is loaded only while the current ID has fewer
than 128 bursts outstanding, the W order queue has room and the tracker is not
giving up a retired ID. ``first_aw`` pulses on the first output AW handshake
of a job.

**W.** Each AW handshake puts the burst (output or record, length) into a
four-entry order queue, and the W path sends the bursts in that order. Output
beats come from the data FIFO. A record's AW is loaded with its first beat,
only while the AW register is empty, and from then on its beats are taken from
``rec`` into a four-beat record buffer, which the W path reads. The next
record's AW can therefore go out while the beats of the one before still wait
for W, and back-to-back 4-beat records such as the checkpoint bursts are
written at one beat per cycle. The W register has a skid register behind it,
so neither source sees ``WREADY`` combinationally.

``rec.ready`` is computed from ``rec.valid`` in the same cycle, because a beat
is taken only when it can be placed: the first beat of a record while the AW
register is empty, and later beats while the record buffer has room. The
interface allows this, since only ``valid`` must not depend on ``ready``. A
record source must therefore raise ``valid`` without waiting for ``ready`` and
hold it with stable fields until the transfer. The checkpoint writer, the
record writer and the run-table writer all drive ``valid`` from a register,
and the bound checker asserts the hold rule on ``rec``.

The write manager is built from the following submodules.

.. list-table::
   :header-rows: 1

   * - Module
     - Instance
     - Contents
   * - ``ibs_wr_record``
     - ``u_record``
     - Record handshake, the four-beat record buffer and the ``done`` and ``err`` outcomes
   * - ``ibs_wr_beats``
     - ``u_beats``
     - W order queue, beat selection between the data FIFO and the record buffer, W and skid registers
   * - ``ibs_wr_response``
     - ``u_response``
     - B register and sorting, the tracker ``ibs_wr_track`` (``u_response.u_track``), owed counts, retired flags and the current ID

**Write IDs.** The write manager owns AWIDs 0 to 3 (``WR_IDS``). All bursts,
output and records alike, go out on one current ID, which starts at 0 after
reset, so the B responses of a job come back in issue order. A tracker
(``ibs_wr_track``) holds the bursts of the current ID in issue order, with
their record flag, entry count, sum, first entry and issue cycle. A per-ID
count of bursts still owed a B is kept beside it for every ID.

When the oldest burst on the current ID times out, the ID is retired. The
tracker then gives up every burst it holds, one per cycle, including an AW
that is still on the bus: each record among them ends with ``rec.err``, and
output bursts end without a commit. An output burst is behind a record only
after the job has failed or stopped, because the job engine writes records
once the job's output has ended or been drained. The next current ID is the lowest one that is not retired. A retired ID comes back
once its owed count has dropped to zero, that is when every burst issued on it
has been answered, unless every ID was retired. If no ID is left when the tracker has given up its bursts,
``wr_ids_retired`` is raised and stays high until reset. From then on no AW is
issued, and every record is taken from ``rec`` and ended with ``rec.err`` at
its last beat. The job engine fetches no further descriptor, and
``STATUS.WR_IDS_RETIRED`` shows the state.

**B.** ``BREADY`` is ``rst_n`` registered, so it is low during reset and
rises at the first clock edge after it. A B waiting then is taken at the next
edge. A B is sorted by its ID as follows.

.. list-table::
   :header-rows: 1

   * - ID state
     - Outcome
   * - Current ID in use, ``OKAY``
     - The oldest burst is retired and committed (output) or ``rec.done`` (record)
   * - Current ID in use, not ``OKAY``
     - The oldest burst is retired, ``wr_err``, ``WR_RESP`` fault (output) or ``rec.err`` (record)
   * - Retired ID with bursts owed
     - Dropped, ``wr_stray``, and the owed count drops by one
   * - No burst owed on the ID, or an ID of 4 or above
     - Dropped, ``wr_stray``

The owed counts and retired flags are cleared only by reset, not by
``job.flush``, so a late B that arrives in a later job is still recognized and
never taken as the response of another burst.

**Timeout.** The tracker stores the issue cycle of every burst in a RAM
wrapper and ages the oldest burst against ``job.cfg.timeout``, registered
once (0 turns the check off). The engine loads that value when it raises the
job's descriptor read, while no write is live, so the records of a job that
never started are timed with its own value too. A burst whose age reaches the timeout
pulses ``wr_timeout``, retires the current ID and reports ``WR_TIMEOUT`` if it
is an output burst. Detection lags the exact age by up to four cycles.

A ``WR_RESP`` or ``WR_TIMEOUT`` fault carries the run and offset of the failed
burst's first entry, which the tracker returns with the burst. A record or
checkpoint burst holds no entry and keeps 0 in both fields. Note that a B
carries only its ID. If the subordinate never answers one burst but answers
the later bursts on the same ID, each of those B responses retires the oldest
burst, and the time-out falls on the last burst issued on the ID, whose first
entry ``WR_TIMEOUT`` then names.

**Commit.** An output burst's entry count and sum are added to
``out_count`` and ``out_sum`` at its ``OKAY`` B. After the first ``WR_RESP``
or ``WR_TIMEOUT`` of a job nothing more is committed. ``out_done`` rises once
the ``eos`` transfer has been taken and every closed burst has its ``OKAY`` B.

**Faults and stop.** A line marked ``bad`` stops the job's output: neither
its burst nor any later one is issued, and the fault is reported by the unit
that marked the line. From a ``bad`` line, a failed burst or ``job.stop`` on,
the write manager takes and drops every incoming line and issues no new
output AW. An AW already on the bus completes, and so does its W data.
Records are still written after a stop. ``wr_idle`` rises once the tracker is
empty and the AW and W paths are empty. Bursts on a retired ID are not waited
for. While a job
runs without a stop, ``wr_idle`` also waits for ``out_done``.

Faults of record bursts go only to ``rec.err`` and the counters, because the
job engine owns the outcome of a record write.

Output buffer codes
-------------------

The integrity checker's output FIFO and the write manager's data FIFO are
``ibs_out_ecc_fifo`` instances. A stored word is the line followed by the
check bits. The line is split into groups of 128 bits from bit 0 (the last
group takes the rest), each group has its own SECDED code (``ibs_secded_enc``),
and the check bits of group 0, group 1 and so on are placed in that order from
the first bit above the line. The head word is corrected on its way out of the
FIFO.

A corrected word is counted once when it is popped (``OUT_CORR``). Both FIFOs
count into the same event bit, so the integrity checker pulses it on even
cycles and the write manager on odd cycles, each from a small count of
corrections still to be reported.

A word with an uncorrectable group ends the job with ``OUT_ECC``. Its ``run``
and ``offset`` are those of the word's first entry, or 0xFFFFFFFF each when a
group that holds those fields is uncorrectable.

- In the integrity checker the word leaves as a ``bad`` line with ``eos``
  clear, so the write manager issues neither its burst nor any later one.
  Later lines still pass through.
- In the write manager the word is read when its beat is sent, after the
  burst's AW. The beat and every later beat of the job go out with ``WSTRB``
  clear, no further output AW is issued, and the bursts issued before it are
  still committed on their B responses. ``out_done`` stays low.

.. list-table::
   :header-rows: 1

   * - FIFO
     - Word
     - Groups
     - First entry's run and offset
   * - Integrity checker output, 16 words
     - flags (``bad``, ``eos``, ``eot``, ``last``) bits 0 to 3, key bits 4 to 135, offsets bits 136 to 255, runs bits 256 to 303, checksum bits 304 to 367, count bits 368 to 370, ``strb`` bits 371 to 434, data bits 435 to 946, check bits from bit 947
     - 8 (7 x 128 + 51)
     - offset bits 136 to 165 (group 1), run bits 256 to 267 (group 2)
   * - Write manager data, 32 words
     - offset bits 0 to 29, run bits 30 to 41, ``strb`` bits 42 to 105, data bits 106 to 617, check bits from bit 618
     - 5 (4 x 128 + 106)
     - group 0

Planting faults
---------------

A testbench can plant a fault for each code of the output side by changing
one word in the memory array of a RAM model (``g_model.mem``), which exists in
every simulation build. The paths are relative to the ``ibs_top`` instance.
Sample ``we`` and ``waddr`` of the RAM at a falling clock edge, where they are
stable and name the write of the coming rising edge. Change the word at the
next falling edge. Both line FIFOs read a word at the earliest on the rising
edge after its write, so the change is always seen. A testbench that samples
``we`` at the rising edge itself can see the write of the next cycle instead,
and its change is then overwritten by the write.

.. list-table::
   :header-rows: 1

   * - Code
     - Memory word
     - Change
   * - ``ORDER_ECC``
     - ``u_integrity.u_in.u_last.g_model.mem[r]``
     - flip two of the key bits 0 to 131 of run r
   * - ``OFFSET_ECC``
     - ``u_out_asm.u_counts.g_model.mem[r]``
     - flip two of the count bits 0 to 29 of run r
   * - ``OFFSET_CORR``
     - the word above
     - flip one bit
   * - ``OUT_ORDER``
     - ``u_out_asm.u_fifo.u_ram.g_model.mem[a]``
     - set the key bytes of the line's first entry to all ones
   * - ``OUT_ECC`` (unit integrity)
     - ``u_integrity.u_fifo.u_fifo.u_ram.g_model.mem[a]``
     - flip two bits of one group, for example data bits 600 and 601
   * - ``OUT_ECC`` (unit write manager)
     - ``u_write_mgr.u_data.u_fifo.u_ram.g_model.mem[a]``
     - flip two bits of one group above group 0, for example bits 306 and 307
   * - ``OUT_CORR`` count
     - either of the two words above
     - flip one bit
   * - ``COUNT``
     - ``u_write_mgr.u_bursts.mem[i]`` (flops)
     - lower the 5-bit entry count (bits 66 to 70) of a closed burst with a count of at least 1
   * - ``CHECKSUM``
     - ``u_write_mgr.u_bursts.mem[i]`` (flops)
     - flip one bit of the burst sum (bits 0 to 65)

**ORDER_ECC.** The table word of run r is read by the run's next pop. Flip the
bits after ``job.start`` and before the run's first pop, when the table holds
the swept zero word. In a resumed job, choose a run with ``committed[r]`` = 0,
or flip after the table write of the run's seed, because a seed that is still
queued is used in place of the table word. Once a run has popped, a pop that
follows the previous pop of its run by one cycle takes the forwarded key and
the next pop rewrites the word, so a flip between pops can be missed. The
checker reports ``ORDER_ECC`` with run r and the entry offset of the pop. A
single flipped bit is corrected and counted in ``ORDER_CORR`` instead.

**OFFSET_ECC.** The count word of run r is read by the run's next entry. In a
merge or resume job, flip the bits after the run's load has been written
(one cycle after the load is taken) and before the run's first entry leaves
the tree. A flip between entries of a run can be overwritten by the next
write of the run or hidden by a forwarded write. The assembler reports
``OFFSET_ECC`` with run r and offset 0xFFFFFFFF, and the job's committed
output ends before the burst that holds the entry.

**OUT_ORDER.** A word of the assembler FIFO holds the line data in bits 371 to
882, so byte k of the line is bits ``371 + 8k`` to ``371 + 8k + 7``. Entry i
of a line starts at byte ``16i``, ``32i`` or 0 for 16-, 32- and 64-byte
entries. With an ascending unsigned key column, an all-ones key sorts after
every other key, so the next entry (in the same line or in the next line) is
below it unless its key is also all ones. The checker reports ``OUT_ORDER``
with that next entry's run and offset. The changed data also alters the
checksum, but the job ends on the order fault first.

**OUT_ECC.** The bit layouts are given under Output buffer codes. The write
manager reads a data FIFO word only when its beat is sent, so a flip planted
right after the write is found after the burst's AW, as described there.

**COUNT and CHECKSUM.** The burst queue of the write manager is a flop FIFO
(``ibs_fifo``) without a code. A word holds the burst's length (bits 71 and
72), entry count (bits 66 to 70) and sum (high word in bits 34 to 65, low word
with its carries in bits 0 to 33). Sample ``u_bursts.push`` and
``u_bursts.wr_ptr`` at the rising edge, and change ``mem[wr_ptr]`` at the
following falling edge, before the burst's AW can take it. The write manager
adds the changed field into ``out_count`` or ``out_sum`` after every check has
passed, and the job engine reports ``COUNT`` or ``CHECKSUM`` at the end of the
job. The two line FIFOs are no longer a place for these faults, because a
changed field there is corrected or ends the job with ``OUT_ECC``.

**IN_ORDER** needs no planted fault. An input run in memory that is not
sorted reports it with the run and the offset of the first entry below its
predecessor.

Timing
------

The integrity checker is synthesized on its own at ``LEVELS`` = 12 through a
wrapper with plain ports:

.. code-block:: sh

   make synth SYN_TOP=ibs_integrity_wrap SYN_PARAMS="LEVELS 12" \
     SYN_EXTRA=dv/unit/out/ibs_integrity_wrap.sv BUILD=build JOBS=2

Slack is the setup slack at the WC corner before placement, in ps, with the
port budgets of ``syn/ibs.sdc``.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Worst register path
     - Failing register endpoints
     - Worst port path
   * - Unregistered last-key table write port
     - 102,433
     - -1,282.6 (``u_in.seed_rd_ptr`` through the write select and the SECDED encoder to the table macro data pins)
     - 801
     - 342.4
   * - Registered write port
     - 103,822
     - 582.8 (table read address to the seed queue search)
     - 0
     - 342.4

Both runs use the CRC-64 built from XOR trees, and no CRC path is among the
worst. The second run also had a separate register for the table read
address, which synthesis merged with ``pop_run[0]`` because both load the
same value. The RTL now drives the read port from ``pop_run[0]`` directly.

For layout at ``LEVELS=8`` the checker is split into four units of
``syn/units.mk``: ``out_integrity_out`` (``ibs_integrity_out``),
``key_norm``, which also stands for the normalizer of the staging,
``out_integrity_in`` and ``out_fifo``. The FIFO head handling and the fault
reports left in ``ibs_integrity`` are not laid out. The sizes and the commands
that measured them are in ``doc/implementation.rst``.

Limits
------

A seed that reached the checker after the first pop of its run would be
written over that pop's key and would not be compared with it. The checker
itself does not detect this case. It relies on the bound above, which only
the bound checker asserts. The end-of-job count and checksum compare is made
by the job engine from ``out_count`` and ``out_sum``.

The write manager checks a data FIFO word only when its beat is sent, after
the burst's AW, so a burst holding an uncorrectable word is issued with its
strobes cleared rather than held back. Checking every line of a burst before
its AW at the full W rate needs about seven checked lines held outside the
RAM (over 4,300 bits of flops) or a second read port, and was not built. The
burst queue of the write manager is flops without a code, and its count and
sum are covered only by the end-of-job compare.

The three writes kept for forwarding are flops without a code.

Verification
------------

Each unit has its own testbench in ``dv/unit/out``, run by the targets in
``mk/out.mk`` with the checkers of ``dv/checkers/ibs_out_chk.sv`` bound in.
The checkers assert the valid/ready rules of the streams and the AXI port,
the credit bound, FIFO overflow, W beat counts against ``AWLEN``, the
128-burst limit, and the write ID rules (no new AW on a retired ID, a B
matched to a burst only on the current ID in use, nothing issued once every ID
is retired). Expected values come from the testbenches: a CRC-64/XZ and
a key encoder written in the bench, and models of the tree, staging and the
AXI subordinate.

.. list-table::
   :header-rows: 1

   * - Target
     - Covers
   * - ``test-out-asm``
     - Random entries of every size with a tree latency of 2 to 12 cycles, payload reads by line and position with lane selection, line returns (every line of a job read with ``req_free`` exactly once, by its last read, and never read after it), line and burst packing, strobes of short final bursts, ``fin`` without entries, ``rsp_err``, per-run offsets from seeded and unseeded run loads with random and few runs, back-to-back entries of one run, run-formation offsets per leaf and tile with loads that must be ignored, the last entry's tree key, tile ends of every entry size, random backpressure, stop and a job after it, rate with a ready sink, one and two flipped bits in a run's count word before its first entry with four runs and with one run read back to back (one ``count_fixed`` pulse, or one ``OFFSET_ECC`` report with the run and offset 0xFFFFFFFF, the entry's line ``bad`` and the run's later offsets counted on from the flipped word), entries marked ``bad`` by the tree from the 121st of a 16-byte job and the 50th of a 64-byte job on (no payload read and no line return from that entry on, and every line from the one holding it ``bad``), an uncorrectable key slot in the 158th entry of a 16-byte job and the 62nd of a 64-byte job, whose tag names a later entry's line and which arrives in the cycle ``job.stop`` rises (no read or line return for it or any later entry, only full lines of earlier entries written, no ``eos``), and no fault report or ``count_fixed`` pulse in any other job
   * - ``test-integrity``
     - Both ``LEVELS`` 12 and 8: one flipped bit and two flipped bits in different groups of an output FIFO word (corrected, one ``out_corr`` per word), two bits in one group (``OUT_ECC`` with the line's run and offset, the line leaves ``bad``) and two bits in the group holding the offset (run and offset all ones), sums against the bench CRC, equal keys, swapped entries for output-order faults in both compare halves with their run and offset, the re-derived key of each line, lines already ``bad``, run-formation tiles of several sizes ended by ``eot`` (with faults inside tiles, and two sorted tiles without ``eot``), the committed pair of a resumed merge and run-formation job, input-order faults with their offsets (also on back-to-back pops of one run), seeds sent in the cycle of the run's first pop and a few pops ahead of it while pops stream, late seeds that all come in the cycle of their run's first pop with pops in every other cycle, so that the seed queue fills and ``seed.ready`` drops (also with a first pop below its seed), seeds sent twice with a bad first key as after a retry, a first pop below its seed, single and double bit flips planted in the last-key table (``ORDER_ECC`` with run and offset, ``order_corr`` for each corrected word that is read), the table cleared between jobs
   * - ``test-write-mgr``
     - W rate with a ready subordinate, 32 back-to-back 4-beat records with a ready subordinate (one W beat per cycle), 32 records of 1 to 4 beats with random gaps in ``rec.valid`` and random ``WREADY``, random ``AWREADY``, ``WREADY`` and B latency with records mixed in, records ahead of waiting output bursts, B responses interleaved across IDs, 128 outstanding bursts, ``SLVERR`` and ``DECERR`` on output bursts and a B that never answers (``WR_RESP`` and ``WR_TIMEOUT`` with the run and offset of the burst's first entry, also for a burst of one line), ``SLVERR`` on a record, a ``bad`` line, a B that never answers followed by its late B in the next job, the same for a record, an output B that times out mid-job and returns (with the B responses queued behind it) while four checkpoint bursts are outstanding on the next ID, four jobs that each retire the ID they used until ``wr_ids_retired`` rises and a record then fails without an AW, one flipped bit and two bits in different groups of a data FIFO word (corrected, counted), two bits in one group in the middle and at the start of a burst (``OUT_ECC`` with run and offset, earlier bursts committed, nothing written from the failing beat on) and two bits in group 0 (run and offset all ones), records after a stop, reset in mid-traffic and transfers waiting as reset ends

The results below were measured by the make targets named.

.. list-table::
   :header-rows: 1

   * - Figure
     - Target
     - Measured
     - Make target
   * - ``out_rate_16b``, ``out_rate_32b``, ``out_rate_64b``
     - at least 0.99 entries per cycle
     - 0.9999 for every size
     - ``test-out-asm``
   * - ``wr_beat_rate``: W beats per cycle over 500 bursts with a ready subordinate
     - at least 0.99
     - 1.0000
     - ``test-write-mgr``
   * - ``wr_record_beat_cycles``: cycles from the first to the last W beat of 32 back-to-back 4-beat records with a ready subordinate
     - 128, one beat per cycle
     - 128
     - ``test-write-mgr``
   * - ``wr_drain_128``: cycles from a stop with 128 output bursts outstanding, whose B responses return together, to ``wr_idle``
     - at most 144 cycles
     - 132 cycles
     - ``test-write-mgr``
