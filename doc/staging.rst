Staging buffer and key normalizer
=================================

The staging buffer (``ibs_staging``) holds the payload of every entry between
its R beat and its read by the output assembler, and each run's staged keys
until the leaf cell pops them. Payload lives in a shared pool of 64-byte
lines. The read scheduler takes a line for each beat of a chunk burst from the
pool's free list, and the output assembler returns the line after it has read
the last entry of the run in it. Keys stay per run, in two key halves of four
slots. Each key carries the payload tag of its entry (line and position in the
line), so the tree hands the tag to the output assembler with the key. A
run's next chunk is requested when one of its key halves has been popped. The
request waits in the forecast tree, keyed by the last key the run has landed,
until the read scheduler pulls it, and an admission count keeps the picks
within the pool. The key column check
(``ibs_key_check``) is the combinational part of descriptor validation that
the job engine uses for the key columns.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ibs_staging``
     - Normalizer instance, payload tags, chunk event delay, drain check, error and event outputs
   * - ``ibs_staging_pay``
     - Payload banks, write queues, read pipeline with SECDED correction
   * - ``ibs_staging_pool``
     - Free-line list (fresh-line counter and recycled-line FIFO), line supply for the read scheduler, line count
   * - ``ibs_staging_admit``
     - Event queues, per-run account, admission count A, pick credits and room, dry marks
   * - ``ibs_staging_raise``
     - Last-key table and the request queue that carries raises, take-offs and dry marks in order
   * - ``ibs_staging_forecast``
     - Forecast tree of waiting requests
   * - ``ibs_staging_keys``
     - Key slot banks with their encoders and read muxes
   * - ``ibs_staging_half``
     - Per-half chunk state, key pop counts, free and first-chunk events, clearing sweep

You must build with ``LEVELS`` of at least 3.

Pool size
---------

E is the largest number of entries that can sit between a leaf pop and the
payload read that returns their line: the FIFOs of cells 1 to ``LEVELS`` - 1
(depth 8 up to ``DEEP_LEVELS``, depth 2 below), four entries per cell
pipeline, and 64 for the output assembler's 32 credits and the payload read
behind them. The pool holds the smallest power of two of lines that is at
least E + 4 x ``2**LEVELS``. An elaboration check stops any build whose pool
breaks that rule or needs more than the 15-bit line field of the tag.

.. list-table::
   :header-rows: 1

   * - Build
     - Tree FIFOs
     - E
     - E + 4 x runs
     - Pool lines
   * - ``LEVELS`` 12 (product)
     - 9,712
     - 9,824
     - 26,208
     - 32,768
   * - ``LEVELS`` 8 (layout)
     - 2,032
     - 2,128
     - 3,152
     - 4,096
   * - ``LEVELS`` 3 (formal)
     - 48
     - 124
     - 156
     - 256

The bound checker asserts that the count of entries popped and not yet read
(``live`` in ``ibs_staging``) never exceeds E, and prints the largest count of
each run.

Payload pool
------------

Every 128-bit quarter of a line carries its own (137,128) SECDED code, so a
stored line is 548 bits. The pool is split into eight single-port banks of
``lines / 8`` words. Line ``n`` is in bank ``n mod 8`` at address ``n / 8``,
so consecutive lines sit in different banks. A beat is written to its line
whole. A beat that carries no entry to merge (see below) has no line and is
not written.

Payload reads have priority and are accepted in every cycle. Each bank has a
write queue of four slots. An arriving beat goes into a free slot of its
bank's queue, or into the slot that already holds the same line, so one line
is never queued twice. A bank writes one queued word in every cycle in which
it is not read. ``beat.ready`` is low only while a beat with a line finds its
bank's queue full, while a seed beat waits for ``seed.ready``, and during
reset. Because reads have priority, a line can still be queued when it is
read, so the read compares its address with its bank's queue and takes the
queued word when one matches.

The read pipeline returns the corrected line on ``pay.rsp_valid`` exactly
``PAYLOAD_RD_LAT`` (4) cycles after the request:

#. bank read and queue compare,
#. RAM or queue word selected,
#. four quarters decoded,
#. response registered.

A request with ``req_free`` set returns ``req_line`` to the free list. Only
the quarters of the entry at ``req_pos`` are judged: quarter ``pos`` for
16-byte entries, quarters 2 x ``pos`` and 2 x ``pos`` + 1 for 32-byte entries
and all four for 64-byte entries. An uncorrectable quarter among them sets
``rsp_err``. One cycle after the response staging pulses
``evt.ecc_pay_uncorr`` and reports ``UNIT_STAGING``, ``ERR_PAY_ECC`` with
``req_run`` and ``req_offset`` of the request on ``err``. An entry with only
corrected quarters pulses ``evt.ecc_pay_corr`` instead. A fault is therefore
reported, and counted, only by the entry that holds it, although the other
entries of the line return the damaged quarter in ``rsp_data``. Reads do not
write the corrected word back.

Free-line list
--------------

``job.start`` resets the list. A fresh-line counter then hands out lines 0 to
``lines - 1`` once, so no sweep is needed, and returned lines go into a FIFO.
Once the counter is spent, lines come from the FIFO. One line per cycle moves
into a 32-line supply register, which offers its four oldest lines and its
count on ``alloc``. The read scheduler takes up to four lines per cycle from
the front of it.

The FIFO keeps each line as its 15-bit number (the pool's own width) with its
SECDED code, 21 bits in all. A gather register collects three returned
codewords and writes them as one 63-bit row into an ``ibs_ram_1r1w`` of
``ceil(lines / 3)`` rows, so that a row fills a 64-bit macro. A row read from
the RAM is handed out one line per cycle through a scatter register, and the
next row is read while the last lines of the one before are taken. A line is taken from the gather register only when no row is stored or
read, so lines leave in the order in which they were returned, and a line
never waits for two more returns. The RAM is read only while the supply has
room.

A corrected FIFO word pulses ``evt.free_corr``. An uncorrectable one is not
handed out and ends the job with ``UNIT_STAGING``, ``ERR_FREE_ECC``, run 0 and
offset 0.

After a job whose tree has sent its end (``tree_end``) without a stop or
flush, staging waits until every popped entry has been read and no return is
in flight, and then counts the free lines: unused fresh lines, the lines in
the gather register, in the RAM rows, in the row read and in the scatter
register, supply lines and a line in flight between them. If the count is not the
pool size, the job ends with ``UNIT_STAGING``, ``ERR_LINE_LOST``, run 0 and
the count found as the offset. A job that was stopped is not checked, and its
lines come back with the next ``job.start``.

Lines of a chunk
----------------

The read scheduler gives a line to every beat of a burst that carries at
least one entry to be merged, that is one at or after the run's first entry
``first`` (c\ :sub:`r` on resume) and before its length. The missing entries
of a short last chunk, the entries before ``first`` in a resumed run's first
chunk and the seed entry ``first - 1`` take no line, and a seed-only burst
takes none at all. The beat carries the line and ``last_lane``, the lane of
its last entry within the run.

Each key is written with the tag {``last``, ``line``, ``pos``}: ``line`` is
the beat's line, ``pos`` the lane (0 to 3 for 16-byte entries, 0 or 1 for 32
bytes, 0 for 64 bytes) and ``last`` is set on the lane ``last_lane``. Because
a run's entries leave the root in run order, the entry with ``last`` set is
the last one read from its line. In run formation staging passes the same
tag with ``last`` clear to the run former on ``rf.key_tag`` and writes the
tag that the run former returns with each sorted key.

Key halves and requests
-----------------------

Each chunk event writes its count and ``last`` flag into the key half it
fills. Every pop adds one to that half's pop count, and the pop that reaches
the count frees the half. Staging tells chunks of one half apart by an 8-bit
count of the run's chunk events, and the same table word marks whether the
run has had a chunk yet in this job, which makes the event the run's first.

A run asks for one chunk per freed key half, and for its second chunk when
its first chunk arrives and is not its last. A half that held the run's last
chunk asks for nothing. Every request is keyed by its run's forecast pair,
the last key of the newest chunk the run has landed and the run index. The
request raised when a half is freed therefore takes the last key of the other
half when that half holds staged keys, and the last key of the freed half
when the next chunk is still in flight. Neither key is later than the true
forecast, because keys within a run never decrease, so a run can have two
chunks in flight.

The keys come from a last-key table of ``2 x 2**LEVELS`` words, one per run
and key half, in ``ibs_staging_raise``. Every beat that carries an entry to
merge writes the normalized key of its ``last_lane`` at its run and half when
the key leaves the normalizer, so the table holds the last key of each half's
newest chunk once that chunk is visible. The key slots cannot serve this
read, because the leaf cell uses their read ports in every cycle. The table
has no check bits. A flipped bit can only change the order in which requests
are served.

A request waits in three places, one after the other:

#. the event queues of ``ibs_staging_admit`` until the account has been
   updated,
#. a request queue of ``2 x 2**LEVELS`` entries while the forecast tree
   sweeps after ``flush`` and ``job.start``,
#. the forecast tree, until it is picked or taken off.

With every queue empty, a free reaches the forecast tree's ``raise_valid``
8 cycles after ``free_valid``. The free event spends 3 cycles in its queue,
which is an ``ibs_ram_fifo`` with two words read ahead. The account is read
two cycles after the engine takes the event, the raise is registered in the
next cycle, and the request queue passes it in 2 cycles, the first of which
reads the last-key table.

Admission
---------

Staging keeps a per-run account in a table of ``2**LEVELS`` words: h, the
run's chunks charged and not yet freed, and ``done``, set once the run's
last chunk has been freed. The sweep after reset and ``flush`` leaves every
run with h = 1, which stands for the first chunk that the read scheduler
issues at load. A run is charged max(1, h) chunks of L lines while it is not
done and h chunks after, with L = 4, 2 or 1 for 64-, 32- or 16-byte entries.
The admission count is A = E + L x (sum of the charges), set to E + L x
``num_runs`` at ``job.start``. A short chunk is charged the full L.

A line is released by a run when the last key in it is popped, and from then
on the line is covered by E. Charging whole chunks until the half is freed
would keep those lines counted twice. A pop that empties a line therefore
takes one line off A at once (a credit) when the run's other half holds an
arrived chunk with keys left, that is while the run is charged two chunks.
Every pop of 64-byte entries and every pop of an odd slot of 32-byte entries
empties a line. The pop that frees the half takes no credit, and the free adds
the half's credits back before it takes off the chunk's charge, so the table
below holds as written. The credits are counted per half in the pop table.
At 16 bytes A stays far below the pool and the credits change nothing.

Admission is decided at the pick. The read scheduler hands out one credit per
free pick-ahead slot on ``pick.credit``, and staging holds them. Staging
registers two flags for the forecast tree. ``pick_enable`` is high while it
holds a credit that no pick has spent, and ``pick_room`` is high while A leaves
room for one more chunk (A + L at or below the pool size). A pick leaves the
forecast tree three cycles after the enabled cycle that let it go, so each
enabled cycle in that window counts as a pick on its way with its credit, and
each one that also had room counts with its L lines. A pick adds L to A in the
cycle it arrives, and the account then corrects its charge. A dry pick (see
below) adds nothing, because the run is charged one chunk already.

The account changes in one pipeline, one event per cycle. Every event waits
in a queue of its own, and the pipeline takes them in the order picks, drops,
first chunks and frees. A pick is therefore counted before any free that
follows it, and a run's second-chunk request is raised before its first
chunk's half is freed. Besides h and ``done``, the account word holds an owed
flag and the half it belongs to.

.. list-table::
   :header-rows: 1

   * - Event
     - Account
     - Request
     - A
   * - Half freed, not the run's last, h was 2
     - h = 1
     - raised into the forecast tree
     - minus L
   * - Half freed, not the run's last, h was 1
     - h = 0, owed set for this half
     - the waiting request is marked dry
     - unchanged
   * - Half freed, the run's last chunk
     - h minus 1, ``done`` set
     - the waiting request, if any, is taken off the tree
     - minus L
   * - First chunk of a run, not its last
     - unchanged
     - raised, keyed by the chunk's last key
     - unchanged
   * - Chunk event with count 0 (a run with nothing to merge)
     - h = 0, ``done`` set
     - none
     - minus L
   * - Pick
     - h plus 1, owed cleared
     - sent to the read scheduler by the forecast tree, and the owed half's
       request is raised
     - plus L, or unchanged for a dry run
   * - Request dropped by the read scheduler (``refill.drop_valid``)
     - h minus 1
     - none
     - minus L

Lines in use never exceed A less L for every run that holds none, and such a
run is always admitted, because it is still charged one chunk. It therefore
finds its lines in the pool, and the tree can never stop for want of payload
space. The account is read two cycles after the event is taken, and the two
writes still on their way to the table are forwarded.

Dry runs
--------

A run whose key half is freed while it holds no other chunk (h was 1) holds
no line. Its request for the other half is already waiting in the forecast
tree, or on its way there. That request stays in the tree in forecast order,
and staging marks it dry. A dry request is picked without the room check,
because its run is already charged the L lines of its chunk. Every chunk
therefore goes out in forecast order, including the chunks of runs that have
run dry, and no request is sent urgent. The freed half's own request is owed.
A run waits in the tree only once, so staging raises the owed request when
the dry request is picked, keyed by the freed half's last key.

The forecast order matters most for dry runs. When the read side is behind,
which it is at 64-byte entries, the urgent queue is served ahead of the tree,
so sending dry runs urgent hands every ARID to dry runs in the order they ran
dry and the forecast order is not used. The transaction-level rate model
(``make rate-model``) gives the following window rates.

.. list-table::
   :header-rows: 1

   * - Entry size
     - Dry runs urgent
     - Dry runs in forecast order
   * - 64 bytes
     - 0.9708
     - 0.9936
   * - 32 bytes
     - 0.9823
     - 0.9987
   * - 16 bytes
     - 0.9828
     - 0.9988

The RTL with dry runs in forecast order measures the following window rates.

.. list-table::
   :header-rows: 1

   * - Entry size
     - Window rate
     - Make target
   * - 64 bytes
     - 0.9942
     - ``test-top-perf-64b``
   * - 32 bytes
     - 0.9980
     - ``test-top-perf-32b``
   * - 16 bytes
     - 0.9980
     - ``test-top-perf-16b``

Marks and take-offs reach the forecast tree through the request queue of
``ibs_staging_raise``, behind every raise made before them. A mark therefore
always finds the run's request in the waiting bits, unless a pick has taken
it, and then the pick is charged as usual. The queue holds ``2 x 2**LEVELS``
entries, because a run has at most two raises, or one raise and one mark or
take-off, outstanding. A raise, mark or take-off passes the queue when the
queue is empty and the forecast tree is not sweeping, so the queue is empty in
steady state.

A request that is picked while admission holds the forecast head back can
only be a dry one, so a full pool could stop the job if the dry runs sat
behind that head. The forecast tree therefore keeps a FIFO of dry runs in the
order they ran dry. When a credit is held and the minimum is held back by
admission, or no minimum is offered, the tree takes the FIFO head instead.
The head is served only if its run is still waiting and dry, and is dropped
silently otherwise, so a FIFO entry never bypasses admission for a run that
holds a line. With the full pool, admission rarely holds the head back, and
the model gives 0.9617 at 64 bytes with the pool cut to 28,672 lines, where
this path is taken.

Picks, frees, first chunks and drops wait in queues in ``ibs_ram_fifo``
(picks in a 4-entry FIFO in flops). A run has at most one of each
outstanding, and at most two frees, so each queue is sized for every run and
the bound checker asserts that none overflows.

``pool_at_limit`` is high in every cycle in which staging holds a credit and
admission has no room. The top-level cover point for the pool at its limit
samples it, and the bound checker prints the number of such cycles at the end
of a simulation, with the picks, dry picks and take-offs.

Run drained alone
-----------------

When the root takes one run at a time (every key equal, or presorted disjoint
runs), the merge waits on that run's chunks. The run has two key halves, so it
can have at most two chunks staged or in flight, and the request for a half
is raised only when that half is freed. The run therefore gets at most 8
entries per round trip from the free of a key half to the next chunk's keys
in the leaf.

The table gives that round trip stage by stage at ``LEVELS`` 12 with a read
latency of 500 cycles. Each count is the one that the named page gives. The
last column is what ``make trace-top-fcst_equal_64b`` measures on the 120
chunks of the last six runs of ``fcst_equal_64b`` that were raised at a free,
and ``make trace-top-fcst_presorted_64b`` measures the same counts on
``fcst_presorted_64b``. Every chunk took exactly these counts, give or take
one cycle in the raise queue.

.. list-table::
   :header-rows: 1

   * - Stage
     - Span
     - Count
     - Page
     - Measured
   * - Raise queue
     - ``free_valid`` to ``raise_valid`` at the forecast tree
     - 8
     - this page, Key halves and requests
     - 8
   * - Replay and group minimum
     - ``raise_valid`` to the earliest pick stage
     - 2 x (``LEVELS`` - 4) + 7 = 23
     - this page, Forecast tree
     - 23 (19 to the group root, 4 to the pick stage)
   * - Pick
     - Pick stage to ``pick_valid``
     - 3
     - this page, Forecast tree
     - 3
   * - Pick-ahead
     - ``pick_valid`` to the issue pipeline
     - 0
     - ``doc/read_sched.rst``, Pick-ahead
     - 0
   * - Issue pipeline
     - Issue pipeline to the AR queue
     - none given
     - ``doc/read_sched.rst``
     - 4
   * - AR
     - AR queue to the AR handshake
     - 1, the AR register (the queue has no count)
     - ``doc/read_sched.rst``, ARID loop
     - 2
   * - Read latency
     - AR handshake to the first beat
     - 500
     - ``doc/interface.rst``, Performance targets
     - 500
   * - Four beats
     - First beat to ``RLAST``
     - 3
     - ``doc/read_sched.rst``, ARID loop
     - 3
   * - R beat path
     - ``RLAST`` to the last beat on ``beat``
     - none given
     - ``doc/read_sched.rst``
     - 4
   * - Normalizer
     - Last beat on ``beat`` to its keys
     - 3 (``KEYNORM_LAT``)
     - this page, Key slots
     - 3
   * - Key slot write
     - Keys to ``keys.avail``
     - 2, with the chunk event in the cycle of the last beat
     - this page, Key slots
     - 12
   * - Round trip
     -
     - 543
     -
     - 562

The limit is 8 entries per 543 cycles, 0.014733 entries per cycle.
``dv/model/gen_fcst_cases.py`` computes it from the counts above, and
``test-top-fcst_equal_64b`` and ``test-top-fcst_presorted_64b`` take it as
their floor. Both measure 0.0147 over the last 576 entries and fail
(``dv/known_issues.txt``).

Every stage with a count takes that count except the key slot write. The
read scheduler sends the chunk event 10 cycles after the chunk's last beat
(14 after ``RLAST``), so the keys wait in their slots for 10 cycles before
staging announces them, 5 cycles after the event. The issue pipeline, the AR
queue and the R beat path, which no page counts, add 9 cycles. All of these
are in the read scheduler. ``make trace-top-fcst_equal_64b`` and
``trace-top-fcst_presorted_64b`` fail on the key slot write for that reason.

The loop closes through the pops of the chunk's four keys, which take 27
cycles from ``keys.avail`` to the free in the same trace and have no count on
the merge tree page. The run being drained therefore gets 8 entries per 589
cycles (0.0136). The rate over the last 576 entries is higher, because each
of the six runs starts its turn with two chunks that were fetched while the
run before it was drained. A run that is drained alone from the start of its
turn (``test-top-fcst_lone_64b`` and ``test-top-fcst_lone_16b``: 4,095 runs
of 4 entries and one of 584 or 392, every key equal) measures 0.0137 and
0.0142 over its last 576 or 384 entries. Both cases fail below 0.012.

The pool drain cases (``test-top-pool_equal_*`` and
``test-top-pool_presorted_*``) keep their floor of 0.012, which lies between
this limit and the 0.008 of a run refilled only once it has run dry.

Resume seeds
------------

A beat with ``beat.seed`` set carries the seed entry of a resumed run in slot
``seed_slot``. Its keys are normalized like those of any beat, and three
cycles later the key of the seed slot's lane goes to the integrity checker on
``seed`` with the beat's run. A beat with ``seed_only`` set belongs to a burst
read only for its seed, so neither its payload nor its keys are written.

The checker can hold seeds back. A beat with ``seed`` set is taken only while
``seed.ready`` is high. The seed therefore leaves staging at most
``KEYNORM_LAT`` cycles after its beat, and two cycles before the chunk event
of that beat could reach ``keys.avail``. The read scheduler must send the seed
beat no later than the last beat of the run's first chunk.

Key slots
---------

Each run has eight key positions (``4 x half + slot``). They sit in sixteen
1R1W banks of ``2**(LEVELS-1)`` codewords, one bank per run parity and
position, addressed by ``run[LEVELS-1:1]``. A codeword is the SECDED code of
the tag and the 132-bit key (150 data bits). A beat writes up to four
positions of one run, and a leaf read touches at most two positions of the
even run and two of the odd run, so no bank ever sees two reads or two writes
in one cycle.

The normalizer takes the beat in the cycle it is accepted (cycle t) and
delivers its keys in t + 3. They are encoded and loaded into the write
register of each bank they go to, and the bank writes them at the end of
t + 4, so a read issued in t + 5 returns them. Every bank has its own write
register and its own copy of the entry size, because a flop that drove the
address or data pins of all sixteen banks would miss the clock period. For the
same reason every bank registers its own read address from ``rd_next_chan``,
which the leaf cell sends one cycle before the read, so the read keeps its
latency. Reads return raw codewords ``KEYSLOT_RD_LAT`` (2) cycles after
``rd_en``. If both positions of one run are equal, the same codeword is
returned twice.

A chunk event is forwarded to ``keys.avail`` exactly ``KEYNORM_LAT + 2`` (5)
cycles later, which covers a last beat accepted in the same cycle as the
event. ``avail_first`` is ``4 x half + first``, ``avail_chunk`` is the
event's ``number`` and ``avail_eot`` is always 0. In run formation the run
former writes the key slots through the same bank registers, and
``keys.avail`` repeats its ``rf.avail`` one cycle later.

Flush and reset
---------------

``job.flush`` and reset start a sweep that clears the half tables and the
account table over ``2**LEVELS`` cycles. ``job.flush`` and ``job.start`` also
sweep the forecast tree. ``job.stg_idle`` stays low during the sweeps and
while any payload write, normalizer stage, delayed chunk event, free-list
write, account event or raise is in flight, or a request waits in a queue. Payload and key contents are not cleared. The integrity
checker's last-key table is cleared by a sweep of the same length from the
same events, and relies on ``stg_idle`` to keep the next job from starting
before its sweep ends.

Note that the job engine reads a descriptor only once every unit is idle, so
a job whose doorbell comes right after reset waits for this sweep (and for
the output assembler's sweep of the same length). ``make test-top-perf-64b``
rings the doorbell in cycle 82 and sees the descriptor read in cycle 4,119,
which is part of its 24,600-cycle first write against the 24,000-cycle
target. Starting a job during the sweep would need a per-run interlock on
every table, which has not been built.

Planting faults
---------------

A testbench can plant an uncorrectable error by flipping two bits of one
codeword in the memory array of a RAM model. The models exist in every
simulation build, because only the layout build (``IBS_ASAP7``) maps the
RAMs to macros. The paths below are relative to the ``ibs_top`` instance.
Sample ``we`` and the write address of the RAM at a falling clock edge, where
they are stable and name the write of the coming rising edge, and flip the
bits at the next falling edge. Every read at a later rising edge returns the
damaged word.

.. list-table::
   :header-rows: 1

   * - Code
     - Memory word
     - Bits to flip
   * - ``PAY_ECC`` (staging)
     - ``u_staging.u_pay.g_bank[b].u_bank.u_ram.g_model.mem[a]``
     - two data bits of quarter q, inside bits ``137 x q`` to ``137 x q + 127``
   * - ``FREE_ECC`` (staging)
     - ``u_staging.u_pool.u_list.g_model.mem[a]``
     - two data bits of slot s, inside bits ``w x s`` to ``w x s + log2(lines) - 1``
   * - ``KEY_ECC`` (merge tree)
     - ``u_staging.u_keys.g_par[p].g_pos[q].u_ram.g_model.mem[a]``
     - two of the data bits 0 to 149

Every SECDED codeword holds its data in the low bits, the Hamming bits above
them and the overall parity bit at the top.

For ``PAY_ECC``, take the line from the beat: ``u_staging.beat.line`` while
``beat.valid``, ``beat.ready`` and ``beat.line_valid`` are high. Then ``b`` is
the line modulo 8 and ``a`` the line divided by 8. The bank queue writes the
word within a few cycles of its beat (watch ``u_pay.g_bank[b].u_bank.u_ram.we``).
Flip bits in a quarter of the entry you mean to fail. Its read returns
``rsp_err``, and staging reports ``PAY_ECC`` with the run and offset that the
output assembler sends with the read. The other entries of the line read
without an error.

For ``FREE_ECC``, watch ``u_staging.u_pool.u_list.we`` and ``waddr`` (a row
of three returned lines being written). Slot s of the row holds the line in
bits ``w x s`` upward, where w is ``log2(lines)`` plus its SECDED check bits
(21 at full size), and slot 0 holds the line returned first. A word is read once, when the fresh lines are
spent and the FIFO reaches it, so the fault is seen only in a job that uses
more lines than the pool holds (at full size, more than 32,768 lines in all).
The read ends the job with ``FREE_ECC``.

For ``KEY_ECC``, ``p`` is ``run[0]``, ``q`` is the key position
``4 x half + slot`` and ``a`` is ``run[LEVELS-1:1]``. The keys of a beat are
written ``KEYNORM_LAT + 1`` cycles after the beat is accepted and can be read
one cycle later, so the flip must follow the write closely. Choose a slot that
holds an entry of the run, because only those are read. The merge tree
decodes the codeword and reports ``KEY_ECC``.

Forecast tree
-------------

``ibs_staging_forecast`` holds the waiting chunk requests and hands out the
one whose run has the smallest forecast pair (132-bit normalized key, run
index). Staging raises a request with its pair, marks it dry when its run
runs out of lines, and takes it off when its run has no chunk left to fetch.
The read scheduler pulls picks while ``pick_credit`` is high. The tree is
built from the modules below.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ibs_staging_forecast``
     - Wiring of the core and the group-root minimum
   * - ``ibs_staging_forecast_core``
     - Input registers, pick issue, clear queues, replay entry, group roots
       with their dry lookup, passed-over counts and errors
   * - ``ibs_staging_forecast_take``
     - Waiting, dry and queued bits, the stage in which picks, take-offs and
       dry marks test and clear them, the pick outputs and the dry FIFO
   * - ``ibs_staging_forecast_slots``
     - Slot words in one bank (``LEVELS`` up to 4) or two banks, their parity
       check and the slot nodes that start a replay
   * - ``ibs_staging_forecast_level``
     - One tree level of the replay with its node RAM
   * - ``ibs_staging_forecast_min``
     - Wiring of the group-root minimum
   * - ``ibs_staging_forecast_cmp``
     - The compares of a range of group roots with every later root, over two
       stages
   * - ``ibs_staging_forecast_win``
     - The winner among the groups not passed over

Every run has one waiting bit, one dry bit and one queued bit. A raise is
registered first, and in the next cycle it sets the waiting bit and writes the
key into the run's slot word. A pick and a take-off each test and clear the
waiting bit in the same pipeline stage, so only the first of them takes the
request, and every taker clears the dry bit with it. When a pick and a
take-off of one run meet in that stage, the take-off wins and the pick is
dropped without an error. A dry mark tests the waiting bit in the same stage.
It sets the dry bit only while the run is waiting and no pick takes it in that
stage, and it pushes the run into the dry FIFO unless its queued bit is set.
You must not raise a run whose waiting bit is set, and you must not raise
while ``busy`` is high. A raise given in the cycle of ``flush`` or in the
cycle before it is dropped.

The pick stage takes the minimum when ``pick_credit`` is high and either
``pick_room`` is high or the minimum's run is dry. Otherwise it takes the
head of the dry FIFO. The FIFO pick tests the waiting and dry bits in the
same stage as every other taker, clears the queued bit, and takes the request
only if the run is still waiting and dry. A run that has left the tree since
it was queued is dropped there without an error, so a FIFO entry can never
take a request that needs admission. The queued bit keeps one FIFO entry per
run, so the FIFO of ``2**LEVELS`` entries cannot overflow. A run that runs
dry again while its old entry is still queued keeps that entry.

The runs are split into 16 groups by the low four bits of the run index, in
every build, so any job of 16 runs or more spreads over all groups. Each
group is a binary tournament tree over its ``2**(LEVELS-4)`` slots. A slot is
occupied exactly when its waiting bit is set, and the slot word holds only the
key and a parity bit. Every node of levels 1 to ``LEVELS`` - 5 keeps the
winner (key, run, valid, parity) in a RAM of its level, with the 16 groups
side by side in the address (node index above the group number). The group
roots are registers. Parity is even over the whole word.

Replays
~~~~~~~

Setting or clearing a slot replays the slot's path to its group root. One
replay enters per cycle for the whole tree. A raise enters in the cycle in
which it sets its waiting bit, ahead of everything else. Picked runs and runs
taken off wait in their own queues and enter in cycles without a raise, picks
first. A dry mark changes no slot and needs no replay. The entry is registered, and in the next cycle the replay reads the
slot pair and both waiting bits. Each slot bank has its own registered ports,
so that no flop drives the pins of both banks. The replay then takes two
pipeline stages per level. The first stage compares the upper
72 bits of the two (key, run) pairs and the second compares the lower bits
and picks the winner. The winner is written to the node RAM of that level in
the same cycle in which the sibling for the next level is read, so a replay
always reads the nodes written by the replays ahead of it and needs no
forwarding above the slots. Waiting-bit clears of the previous cycle are
forwarded into the slot stage. A raise that sets its bit in the read cycle
is not forwarded, because its key is not yet in the slot word that was read.
Its own replay reads next and covers it.

Because every replay reads the current state instead of carrying a change,
replays can enter in any order, and once none is in flight every node holds
the minimum of its subtree.

Group-root minimum
~~~~~~~~~~~~~~~~~~

The 16 roots are compared pairwise in 120 comparators over two stages (upper
and lower 72 bits). A third stage masks the groups that are passed over and
registers the run of the one group that is below all others, with the dry
bit of that run. Each group root's dry bit is looked up in two stages beside
the first two compare stages. A group holds only runs of one index mod 16, so
each lookup covers ``2**(LEVELS-4)`` bits. The bit can be a few cycles late.
A late set only sends the minimum through admission, and a cleared bit
belongs to a run whose group is passed over. Comparing every
pair costs area, but it lets a group that is passed over drop out of the
minimum in the next cycle. A binary tree of compares would keep offering it
for the whole depth of the tree.

A group is passed over from the moment a clear of one of its slots is raised
until that clear has passed the minimum. A pick of the minimum counts from its
pick stage and a take-off from the cycle it is given. The count is released
when the replay of the clear has been in the compare stages for two cycles, or
at the test stage when the pick or take-off took nothing. A FIFO head is often
stale, so a FIFO pick counts only from the test stage that takes the request.
Until then no other pick of its group issues. Sets and dry marks do not pass
a group over. A pick of the minimum is issued only when ``pick_credit`` is
high, no sweep runs, the minimum is valid and its group is neither passed
over nor that of a FIFO pick still before its test stage. A FIFO pick needs
the same for the group of the head, so each group has at most one clear in
flight.

Ports
~~~~~

.. list-table::
   :header-rows: 1

   * - Port
     - Direction
     - Meaning
   * - ``flush``
     - in
     - Pulse at job start and on flush. Clears every waiting bit, kills the
       pipeline and starts the node sweep.
   * - ``busy``
     - out
     - High during the sweep after reset and ``flush``
   * - ``raise_valid``, ``raise_run``, ``raise_key``
     - in
     - Request of a run with its forecast key, at most one per cycle
   * - ``move_valid``, ``move_run``
     - in
     - Take a run's request off the tree, at most one per cycle, never stalled
   * - ``dry_valid``, ``dry_run``
     - in
     - Mark a run's request dry, never in a cycle with ``move_valid``
   * - ``pick_credit``
     - in
     - A pick may be issued in this cycle
   * - ``pick_room``
     - in
     - Admission has room for a chunk in this cycle
   * - ``pick_valid``, ``pick_run``, ``pick_dry``
     - out
     - The run whose request was picked, and whether it was dry
   * - ``err_valid``, ``err_code``, ``err_run``
     - out
     - One-cycle report of the first error after reset or ``flush``

``KEY_W`` (default ``KEY_W_DEF``, 132) sets the key width, so that the proof
can use short keys. Every output is registered.

.. list-table::
   :header-rows: 1

   * - Event
     - Latency
   * - ``move_valid`` or ``dry_valid`` to its test stage
     - 2 cycles
   * - ``pick_credit`` (in the pick stage) to ``pick_valid``
     - 3 cycles
   * - ``raise_valid`` to the earliest pick stage that can take the request
     - 2 x (``LEVELS`` - 4) + 7 cycles (23 at ``LEVELS`` 12)
   * - Pick stage to the next pick stage of the same group
     - 2 x (``LEVELS`` - 4) + 9 cycles (25 at ``LEVELS`` 12)
   * - ``flush`` to ``busy`` low
     - 8 x ``2**(LEVELS-4)`` + 1 cycles, or 2 cycles when ``LEVELS`` is at most 5

Because the pick stage runs three cycles before ``pick_valid``, staging must
lower ``pick_credit`` in time for the credits it holds, and ``pick_room`` for
the room. A pick that meets a take-off of its run, and a stale FIFO head, are
dropped, so they can cost a credit for no request. Staging sees this as a pick
stage without a ``pick_valid``.

Errors
~~~~~~

.. list-table::
   :header-rows: 1

   * - Code
     - Cause
     - ``err_run``
   * - ``FCST_PARITY`` (0x24)
     - A slot word of a waiting run or a node word read by a replay fails its
       parity
     - The run of the slot, or the run field of the node word
   * - ``FCST_PICK`` (0x25)
     - A pick of the minimum finds its waiting bit clear and no take-off of
       that run in the same stage
     - The picked run

Staging maps these onto its error interface with ``UNIT_STAGING``. Only slot
words of waiting runs are checked, because the slot RAM is never cleared. The
sweep writes every node word with zeros and good parity.

Memories
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Storage
     - Words x bits at ``LEVELS`` 12
     - Kind
   * - Slot words, even and odd slot banks
     - 2 x 2,048 x 133
     - ``ibs_ram_1r1w``
   * - Node RAMs, levels 1 to 7
     - 2,048 + 1,024 + ... + 32 = 4,064 x 146
     - ``ibs_ram_1r1w`` per level
   * - Group roots
     - 16 x 145
     - Registers
   * - Waiting, dry and queued bits
     - 3 x 4,096 x 1
     - Registers, read 64 at a time and then selected
   * - Move queue and dry FIFO
     - 2 x 4,096 x 12
     - ``ibs_ram_fifo``
   * - Pick queue
     - 16 x 12
     - ``ibs_fifo``

The slot pair of a replay is read from the two banks at one address, so a
raise writes one bank while a replay reads both. Each group has at most one
pick whose clear has not passed the minimum, so the pick queue holds 16. The
move queue holds ``2**LEVELS`` take-offs. It can overflow only if raises take
nearly every entry cycle for thousands of cycles while the same runs are
raised and taken off again, and the bound checker asserts that it never
overflows.

Verification
~~~~~~~~~~~~

Run ``make lint-forecast test-forecast test-forecast-parity test-forecast-rate formal-forecast``. The last runs ``formal-forecast-once`` and ``formal-forecast-live``, which ``make formal`` also runs side by side.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``lint-forecast``
     - Verilator ``-Wall`` at ``LEVELS`` 12, 8, 4 and 3 (the last two with
       4-bit keys) and slang at 12 and 8
   * - ``test-forecast``
     - ``dv/unit/forecast/tb_forecast.sv`` at ``LEVELS`` 8 and 12 on fixed
       seeds, with the bound checker. A model of waiting and dry runs and keys
       in the bench checks that every pick, take-off and dry mark that takes
       effect names a waiting run, that a take-off or mark of a waiting run
       takes effect unless a pick took the run first, that ``pick_dry``
       matches the model, that a pick without room is dry, and that every
       raised run leaves, after each drain. A pick enabled with room after 2 x
       (``LEVELS`` - 4) + 24 quiet cycles must be the smallest waiting (key,
       run) pair. Traffic uses equal keys, four distinct keys and random keys,
       raise rates up to one per cycle, room withheld in a quarter of the
       cycles, and a flush in the middle. Directed cases place the take-off of
       one run in the cycle of its pick and one cycle before and after it,
       pick a dry minimum without room, and, with a run that is not dry at
       the root of every group and no room, check that the dry runs are
       picked in the order they were marked. The pick rate is measured with
       requests in 1, 4, 8 and 16 groups and reported.
   * - ``test-forecast-parity``
     - The same bench at ``LEVELS`` 8 with ``+faults``, without the bound
       checker because the faults break its invariants. Four times each: a
       flipped key bit in a slot word and in a level-1 node word
       (``FCST_PARITY`` with that run) and a cleared waiting bit under the
       minimum (``FCST_PICK`` with that run). After each parity report, picks
       over the bad word must give no second report. Random traffic follows a
       flush.
   * - ``test-forecast-rate``
     - The same bench with the bound checker and ``+rate`` at ``LEVELS`` 12
       and 8. It runs only the pick rate cases with requests in 4, 8 and 16
       groups, reports the shortest time between two picks of one group, and
       fails when requests over 8 or 16 groups give less than 0.25 picks per
       cycle. The 4-group figure is reported without a target.
   * - ``formal-forecast``
     - SymbiYosys on ``dv/formal/forecast/ibs_forecast_formal.sv`` with every
       input free except that a raise is never given while busy, nor for a run
       raised and not yet taken unless that run is picked or taken off in the
       same cycle, and that a take-off and a dry mark never come in one cycle.
       ``forecast_once.sby`` (``LEVELS`` 2, 4-bit keys,
       ``smtbmc yices``) proves by k-induction of length 12, so without a
       bound on the trace, that every pick, take-off and dry mark that takes
       effect names a request raised and not yet taken, that a pick's dry flag
       matches the marks that took effect, that a pick without room is dry,
       that no pick and take-off name one run in one cycle, and that the dry
       FIFO never overflows. ``forecast_live.sby`` (``LEVELS`` 3, 2-bit keys,
       ``abc bmc3``) checks for 18 cycles from reset that no error is reported
       and that a waiting request is picked within 10 quiet cycles. A quiet
       cycle has ``pick_credit`` and ``pick_room`` high, no raise, take-off,
       mark or pick, and both queues empty.

The induction rests on invariants of the long-lived state, which the harness
asserts beside the claims, so each is proved as well:

* every waiting run has a request raised and not yet taken, and every such
  request is waiting, in its raise stage or picked in this cycle
* every dry run is waiting and has a dry mark that took effect, and every
  waiting dry run is queued
* the dry FIFO holds every queued run exactly once, except a run whose FIFO
  pick is between its issue and its test stage, which it no longer holds
* the count that passes a group over equals the clears of that group on
  their way, from the pick or take-off to the release, and at most one of
  them is a pick
* a valid group root names a waiting run unless a replay of a clear of its
  group is on its way, and a group root names a run of its own group
* the pointers and counts of the dry FIFO, the move queue and the pick queue
  agree

These invariants name the pipeline stages of a clear (pick, test, the two
queues, entry, slot read and the two release stages), and they take every
group to hold one slot, so the harness stops with an error above ``LEVELS``
4. A change to the replay path needs the harness changed with it.
``LEVELS`` 2 is used because it has four groups that meet at the minimum,
and a dry FIFO and a move queue of four runs each. ``make
formal-forecast-once`` passed in 164 seconds (109 seconds of CPU) with the
machine shared by other builds. The following runs were made by hand with
``sby``, outside any make target, on the harness before it allowed a raise
in the cycle of its run's pick or take-off. At ``LEVELS`` 3 (length 12) and
``LEVELS`` 4 (length 8) the induction had not finished after 8 and 20
minutes and was stopped. Before the invariants were added, ``abc pdr`` had
not decided the claims at ``LEVELS`` 2 or 3 after 3 minutes.

The proof assumes that the move queue never overflows. With that
assumption turned into an assertion, a bounded run by hand on that harness
found the four entries of the ``LEVELS`` 2 queue full in step 9, with a
raise in every cycle and each raised run taken off at once, because raises
go ahead of the replays. The queue holds ``2**LEVELS`` take-offs, and the bound checker
asserts that it never overflows. The proof leaves out the replay levels and
node RAMs, which only exist from ``LEVELS`` 5 on, and parity errors, and it
makes no claim that a request is ever picked. That claim is the bounded
``forecast_live.sby``.

With a one-line fault in a copy of ``ibs_staging_forecast_take.sv`` that
queues every dry mark (``queue_push = dry_take``), ``forecast_once.sby`` run
by hand on that harness fails in its base case at step 7 on the invariant
that the dry FIFO holds every queued run once.

The bound checker ``dv/checkers/ibs_forecast_chk.sv`` asserts the raise rules,
that every pick and take-off takes a request raised and not yet taken, that a
pick without room is dry, that every dry run is waiting and every waiting dry
run is queued, that the dry FIFO never overflows, that a waiting request is
picked within 2 x (``LEVELS`` - 4) + 16 quiet cycles with room and a waiting
dry run within ``2**LEVELS`` more without it, that every
valid group root and the minimum name a waiting run unless their group is
passed over, that neither queue overflows and that a group is never released
while it is not passed over. It also asserts every invariant of the induction
above at the build's own size. It keeps the contents of the three queues, the
dry marks and the replays between the entry and the release from their own
events, where the proof reads the FIFO memories and the stage registers. The
proof properties have the same form in the checker. There is only one pick
port, so at most one pick per cycle holds by construction.

.. list-table::
   :header-rows: 1

   * - Requests spread over
     - ``LEVELS`` 8
     - ``LEVELS`` 12
     - Target
   * - 1 group
     - 0.059
     - 0.040
     - none
   * - 4 groups
     - 0.248
     - 0.163
     - none
   * - 8 groups
     - 0.474
     - 0.323
     - 0.25
   * - 16 groups
     - 0.525 (0.527 in ``test-forecast-rate``)
     - 0.519 (0.520 in ``test-forecast-rate``)
     - 0.25

The table gives picks per cycle from ``make test-forecast`` (1 to 16 groups)
and ``make test-forecast-rate`` (4 to 16 groups), with ``pick_credit`` held
high and no other traffic, between the first pick and the pick that leaves
half of the requests. The two targets run on different seeds, which moves
the 16-group figure by up to 0.002.
With 16 groups two picks of different groups can fall in consecutive cycles,
which lifts the rate above 0.5.

The read side needs one pick per four cycles, because a chunk burst is four R
beats and the R channel carries one beat per cycle. A pick passes its group
over until the replay of its clear has passed the minimum, and
``test-forecast-rate`` measures 2 x (``LEVELS`` - 4) + 9 cycles between two
picks of one group (25 at ``LEVELS`` 12, 17 at ``LEVELS`` 8). A group
therefore picks at most once in that time, and 8 groups give at most 8 picks
in 25 cycles (0.32) at ``LEVELS`` 12. With requests spread over 8 groups or
more the tree sustains the read side's need at both sizes, and with fewer
groups it gives less. Any job of 16 runs or more spreads over all 16 groups
(see above). The replay takes 2 x (``LEVELS`` - 4) of those cycles, and the
other 9 are the register stages of the pick, the test stage, the replay
entry, the group root and the minimum.

The rate model (``make rate-model``) was run with a forecast pick in every
fourth cycle and nothing faster, beside its usual pick in every second
cycle. Dry runs are in forecast order in both.

.. list-table::
   :header-rows: 1

   * - Entry size
     - Every fourth cycle
     - Every second cycle
   * - 64 bytes
     - 0.9936 (``dry_in_order_64b_pick4``)
     - 0.9936 (``dry_in_order_64b``)
   * - 32 bytes
     - 0.9946 (``dry_in_order_32b_pick4``)
     - 0.9987 (``dry_in_order_32b``)
   * - 16 bytes
     - 0.9941 (``dry_in_order_16b_pick4``)
     - 0.9988 (``dry_in_order_16b``)

At 64 bytes the read side is the limit and the slower pick costs nothing. At
32 and 16 bytes a pick in exactly every fourth cycle leaves no slack to catch
up, and late refills rise from 1.7% to 6.4% and 6.7%. The tree picks faster
than that floor with requests over 8 groups or more (table above), and the
RTL's 32- and 16-byte rates under Dry runs were measured with it.

Synthesis
~~~~~~~~~

The unit is synthesized on its own at ``LEVELS`` = 12:

.. code-block:: sh

   make synth SYN_TOP=ibs_staging_forecast SYN_PARAMS="LEVELS 12" JOBS=2

Slack is the setup slack at the WC corner before placement, in ps, with the
port budgets of ``syn/ibs.sdc``. A load-bound path has a gate slower than
400 ps, which before placement means an unbuffered net into many macro pins.
The RAMs map to 221 ``fakeregfile_128x64``, 3 ``fakeregfile_64x64`` and 4
``fakeregfile_32x46`` macros, so an address bit of a 2,048-word RAM drives 48
macros.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Macros
     - Worst register path
     - Failing register endpoints
     - Worst port path
     - Failing port endpoints
   * - Replay entry and raise not registered
     - 143,278
     - 228
     - -2,177.9 (replay entry to ``e_run`` and the slot bank read addresses)
     - 973, all load-bound
     - -1,179.4 (``raise_run`` to the waiting bits)
     - 4,807
   * - Raise and entry registered, slot banks with their own ports
     - 143,493
     - 228
     - -36.5 (level-1 ``a_run`` to its node RAM write address)
     - 288, all load-bound
     - 807.8
     - 0
   * - Node RAMs with their own ports (current)
     - 144,431
     - 228
     - 929.1 (``w1_move_run`` to the passed-over counts)
     - 0
     - 862.5
     - 0

Of the current cells, 54,238 are in the group-root minimum with its 120
comparators. The unit holds 13,181 flops and 228 macros (61,834 um\ :sup:`2`
of macros beside 18,159 um\ :sup:`2` of cells).

Planting faults
~~~~~~~~~~~~~~~

The paths below are relative to the ``u_core`` instance of
``ibs_staging_forecast`` (``u_dut.u_core`` in the unit bench). The addresses below hold for ``LEVELS`` of at
least 5, where there are two slot banks, and the level-1 node RAM exists for
``LEVELS`` of at least 6. Flip a key bit while no
write to that word is due, as the bench does after a quiet period.

.. list-table::
   :header-rows: 1

   * - Word
     - Path
     - Address and bits
   * - Slot word of run r
     - ``u_slots.g_bank[b].u_ram.g_model.mem[a]``
     - ``b`` is bit 4 of r, ``a`` = 16 x (r >> 5) + (r mod 16), key bits 0 to
       131
   * - Level-1 node word holding run r
     - ``g_pair.g_level[1].u_level.g_ram.u_ram.g_model.mem[a]``
     - ``a`` as above, key bits ``LEVELS`` to ``LEVELS`` + 131
   * - Waiting bit of run r
     - ``u_take.waiting[r]``
     - one bit

A slot fault is seen when a replay of the run or of its pair partner (r xor
16) enters, and a node fault when a replay in the sibling subtree of the next
level (r xor 32) reads the word. Clearing the waiting bit of the run at the
minimum gives ``FCST_PICK`` at its next pick.

Key normalizer
--------------

``ibs_key_norm`` implements the normalized key of the interface specification.
Lane i takes entry i of the 64-byte word (16-byte entries at byte 16i,
32-byte entries at byte 32i for lanes 0 and 1, a 64-byte entry in lane 0).
With ``LANES`` = 1, the entry is taken from the low bytes. ``out_valid`` follows
``in_valid`` by exactly ``KEYNORM_LAT`` (3) cycles. The column settings travel
down the pipeline with the data, so you may change them in any cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Work
   * - 1
     - byte select indices for every column byte and null byte
   * - 2
     - one 64:1 byte mux per column byte, bytes placed most significant first
   * - 3
     - float canonicalization, sign and order inversion, null rank, packing
       into 132 bits

Packing places column c at bit ``8 x (width of earlier columns) + c`` from the
top, so the shift reduces to a fixed c-bit shift followed by a byte shift.

``ibs_key_check`` returns ``ok`` when ``num_cols`` is 1 to 4, the entry size is
0 to 2, every used column has zero reserved bits, a type of 0 to 4 with a width
that fits the type, lies inside the entry together with its null byte (when
``null_en`` is set), every unused column is all zero, and the widths sum to at
most 16 bytes.

Memories
--------

Every memory is an ``ibs_ram_1r1w``, directly or inside ``ibs_ram_fifo`` or
``ibs_staging_table``, except the payload banks, which are single-port. The
sizes are given for ``LINES`` pool lines and ``2**LEVELS`` runs.

.. list-table::
   :header-rows: 1

   * - Memory
     - Words x bits
     - Protection
   * - Payload pool, eight banks
     - ``LINES`` x 548
     - SECDED per 128-bit quarter
   * - Free-line list
     - ``ceil(LINES / 3)`` x 63
     - SECDED per line
   * - Key slots, sixteen banks
     - 16 x ``2**(LEVELS-1)`` x 159
     - SECDED
   * - Chunk count per run, key halves, pop counts (five tables)
     - ``2**LEVELS`` x 9, 2 x ``2**LEVELS`` x 13, 2 x ``2**LEVELS`` x 15
     - None
   * - Account
     - ``2**LEVELS`` x 4
     - None
   * - Last key of each key half
     - 2 x ``2**LEVELS`` x 132
     - None
   * - Request queue ahead of the forecast tree
     - 2 x ``2**LEVELS`` x (``LEVELS`` + 1)
     - None
   * - Free events
     - 2 x ``2**LEVELS`` x (``LEVELS`` + 8)
     - None
   * - First-chunk events
     - ``2**LEVELS`` x (``LEVELS`` + 5)
     - None
   * - Drops
     - ``2**LEVELS`` x ``LEVELS``
     - None

Verification
------------

Run ``make lint-keynorm lint-staging test-keynorm test-staging formal-pool``.
The staging unit is linted through a harness
(``dv/unit/staging/ibs_staging_lint.sv``) that drives its interfaces from
ports, at ``LEVELS`` = 12 and 8. The bench is ``dv/unit/staging/tb_staging.sv``
with its drivers and cases in the ``tb_staging_*.svh`` files beside it.

.. list-table::
   :header-rows: 1

   * - Test
     - Checks
   * - ``test-keynorm``
     - 36 hand-computed vectors covering every type, both orders and every null
       mode, with -0.0, +0.0, NaN encodings, infinities and denormals. Binary64
       key order against real-number order. 3,000 random vectors against a
       bench reference model in every lane. Every vector of
       ``dv/tests/cases/keynorm/vectors.txt`` (a missing file fails the test).
       ``ibs_key_check`` on 18 good and bad column sets.
   * - ``test-staging``
     - At ``LEVELS`` 8 and 12 the bench plays the read scheduler, the leaf cell
       and the output assembler. Its own model gives every expected value: the
       pool size from the sizing rule, the free list (fresh lines in order,
       then returned lines in return order), each key with its tag, each
       payload line and the admission count. Random chunks of 16-, 32- and
       64-byte entries (runs of 0 to 18 entries, runs of 1 and 5, resumed first
       chunks) check every offered line, key, tag, payload read and refill
       request, and the line count after each drained job. The bench holds
       four pick credits like an empty pick-ahead and counts every pick and
       dry pick. Further cases: a key half released by its last pop
       before any payload read, a line never returned (``LINE_LOST`` with the
       count found), admission with every run's second chunk raised (exactly
       (lines - E - 4 x runs) / 4 picked at 64 bytes, the room given back by a
       freed half, by a drop and by four credited pops each picking the
       waiting run with the smallest forecast pair from the bench's own keys,
       a run holding none picked as a dry run with A at its limit), a single
       and a double flip in a
       payload line at every entry size (the double flip reported once, by its
       own entry, with run and offset), a corrected and an uncorrectable
       free-list word (``FREE_ECC``), resume seeds, bank queue backpressure,
       one beat in and one read out per cycle at 16 bytes, and a reset
       mid-traffic.
   * - ``formal-pool``
     - SymbiYosys on ``ibs_staging_pool`` with 8 lines and an 8-line supply
       (``dv/formal/staging``). Every input is free except that the read side
       takes at most the offered count, one burst of at most one chunk (1, 2
       or 4 lines, fixed at job start) per take into a pick-ahead of at most
       four bursts, and returns only lines in use that the pick-ahead no
       longer holds. The harness keeps the admission count of two runs as the
       sum over the runs of one chunk or the lines the run holds, whichever
       is larger. A take for a run that holds no line is dry. It charges
       nothing and needs no room, which is how the dry FIFO is served while
       admission holds the minimum back. Any other take is made only while
       the count stays within the pool. It asserts that no line is handed out
       while in use or twice in one take, that the pick-ahead never holds more
       than four bursts or a line not in use, that four lines are offered
       within 8 cycles when four are free and nothing is taken, that the
       admission count never passes the pool, that the lines in use leave one
       chunk free for every dry run, and that a dry run with room in the
       pick-ahead finds a chunk offered within 8 cycles when nothing is
       taken. It is a bounded check of 12 cycles from reset (``abc bmc3``).

The 12 cycles of ``formal-pool`` cover the fresh lines, the first returns
and every entry size, but not a free list that has wrapped. Each step costs
about four times the one before from step 11 on (a run by hand at a depth
of 24 reached step 11 after 32 seconds, step 12 after 115 and step 13 after
473, and was stopped), so the depth stays at 12. An unbounded run with ``abc pdr`` on the
harness before the dry rule was stopped undecided after 20 minutes. The
harness leaves out the entries between a leaf pop and their line's return
(E is taken as zero), runs that have no chunk left, more than two runs, the
forecast tree and its dry marks (a take is dry when the harness's own count
of the run's lines is zero), and bursts that leave the pick-ahead one at a
time (an issue sends every burst it holds). ``make
formal-pool`` passed in 44 seconds (17 seconds of CPU). The bound checker
mirrors only the first of the three admission properties (A stays within the
pool). It does not count dry runs, so the free chunk of every dry run and
the time a dry run waits for its lines are checked in the proof alone.

The bound checker ``dv/checkers/ibs_staging_chk.sv`` runs in every top-level
test. Besides the handshake and latency rules it keeps its own bitmap of the
lines in use from the allocation and return events and asserts that no line
is handed out while in use and none is returned while free. It also asserts
that A never exceeds the pool, that the lines in use never exceed A, that
the entries between a leaf pop and their read never exceed E, and that no
event or request queue overflows. It keeps its own waiting bit per run and
asserts that a run is raised only while not waiting and picked or moved only
while waiting, so no run is picked twice without a new request between. A
pick must follow an enabled cycle by three cycles, and staging never holds
more than four credits. The read scheduler's checker asserts that the
pick-ahead never holds more than four bursts and that every burst that
carries an entry to merge takes its lines. The bitmap check is the simulation mirror of
the first ``formal-pool`` property.

Timing
------

The figures below are from the fixed-half RTL before the pool. The pooled
RTL has not been synthesized yet. The unit is synthesized on its own at
``LEVELS`` = 12 through its lint harness, which gives it plain ports:

.. code-block:: sh

   make synth SYN_TOP=ibs_staging_lint SYN_PARAMS="LEVELS 12" \
     SYN_EXTRA=dv/unit/staging/ibs_staging_lint.sv BUILD=build JOBS=2

Slack is the setup slack at the WC corner before placement, in ps, with the
port budgets of ``syn/ibs.sdc`` (inputs arrive 30 % of the period late). The
first row is the RTL before every table and key slot bank got its own
registered ports and control copies, and the second row is the current RTL.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells
     - Worst register path
     - Failing register endpoints
     - Worst port path
     - Failing port endpoints
   * - Shared control flops
     - 297,813
     - -6,592.4 (``u_half.sweeping`` to the macros of every half table)
     - 7,081
     - -11,348.2 (``cfg`` to the key slot macros)
     - 44,301
   * - Registered ports per bank
     - 304,464
     - 1,280.1 (normalizer stage 3)
     - 0
     - -10,830.2 (``rd_chan`` to the key slot macros)
     - 6,831
   * - Registered ports per bank, payload read request registered in ``ibs_staging_pay``
     - 303,824
     - -216.3 (payload read request register through the bank decode to the chip enables of bank 6)
     - 60
     - -10,830.2 (``rd_chan`` to the key slot macros)
     - 5,376

In the third run synthesis merged the payload read request register of
``ibs_staging_pay`` with the read address register of one half table
(``u_half.g_half[1].u_key_done``), because both load ``pay.req_run``. The
merged flop drives the bank decode of the payload banks and the address pins
of that table, and the 60 failing endpoints are payload macro chip enables
behind that decode.

The second run had the remaining failing endpoints below, all macro pins
driven straight from ports. In the third run only ``rd_chan`` is left.

.. list-table::
   :header-rows: 1

   * - Port
     - Macros
     - Worst slack
     - Endpoints
   * - ``rd_chan`` (key slot read address)
     - every key slot bank
     - -10,830.2
     - 5,376
   * - ``pay_req_run``
     - payload banks
     - -239.1
     - 765
   * - ``pay_req_tag``
     - payload banks
     - -243.9
     - 30
   * - ``cfg`` (entry size, through the payload word select)
     - payload banks
     - -252.7
     - 660

The three payload paths fail by less than the 667 ps input delay of the port
budget. At the top level they start at registers in the output assembler and
the job engine instead, and they have not been timed there. In the runs
above ``rd_chan`` came from the merge tree and reached the address pins of all
sixteen key slot banks. Each bank now registers its own copy of
``rd_next_chan``, which the leaf cell sends a cycle ahead, so
``KEYSLOT_RD_LAT`` is unchanged. That RTL has not been synthesized yet.

Limitations
-----------

The key slot read address is registered once per bank, a single level of
copies fed from ``rd_next_chan``, and the timing of that net and of the
per-bank read enables (still decoded from ``rd_pos_*`` in the read cycle) has
not been measured.

A run drained alone by the root (presorted disjoint runs, every key equal)
can have at most two chunks staged or in flight, so it is merged at 8
entries per round trip of its request path (see Run drained alone). This is
a limit of the design.

Rate model
----------

``dv/model/rate_model.py`` is a cycle-stepped model of a merge job from the
leaf pops to the read port. It is written from the unit pages (this page, the
merge tree page and the read scheduler page), not from the RTL. You run it
with ``make rate-model JOBS=2``. It is not part of CI, because each
configuration takes up to a minute. Every configuration prints its figures as
``MEASURE`` lines, and a configuration that stalls, overruns the pool or does
not finish stops the target with ``FAIL rate-model: NAME did not complete``.

The model contains the following parts.

.. list-table::
   :header-rows: 1

   * - Part
     - Modelled as
   * - Merge tree
     - Twelve cells that each admit one item per cycle, retries of owed channels
       ahead of requests from above. A request whose pair lacks a head spends its
       compare slot and raises the owed count. FIFO depth 8 in cells 1 to 7 and
       2 below, a request reaches the cell below 3 cycles after admission, a push
       is readable 4 cycles after admission (7 at the leaf), the root output
       follows in 3 cycles, 8 request credits per cell (16 into the predictor),
       and two releases per boundary channel in any 9 cycles.
   * - Staging account
     - h per run, charges of max(1, h) chunks, line credits at pops,
       A = E + L x (sum of the charges) with E = 9,824, and admission while
       A + L stays at or below 32,768 lines.
   * - Current request order (``classes``)
     - The fresh queue, then the three older queues after 512 cycles, urgent
       refills at a free with h = 1, promotions, a 16-entry urgent queue and a
       normal queue served after every first chunk, five-entry AR queues.
   * - Forecast order (``forecast``)
     - Waiting requests keyed by the last landed (key, run), or by the last key of
       the freed half while the chunk before is in flight. First chunks and runs
       that hold no chunk go to the urgent queue. A pick-ahead of four bursts
       that take their lines when picked and their ARID when they leave, and one
       forecast pick every two cycles (``--pick-interval`` sets the interval).
   * - Read port
     - 128 ARIDs, the first beat 500 cycles after the AR, one beat per cycle,
       bursts in AR order without interleaving as the testbench's memory model
       sends them, and the ARID reused in the cycle after ``RLAST``.
   * - Key arrival
     - Keys visible 19 cycles after ``RLAST``.

The specification does not give the time from ``RLAST`` to ``keys.avail``,
so the model takes the 19.0 cycles that ``make trace-top-perf-64b`` measures.
With 6 cycles the 64-byte rate of the current order moves by 0.0006.
The 64- and 16-byte configurations regenerate the keys of
``build/cases/perf_4096x64b`` and ``perf_4096x16b`` exactly as
``gen_cases.py`` draws them. The other random configurations use uniform
8-byte keys from NumPy with seed 1.

For every idle root cycle the model names the dry leaf (a run with every
landed key popped) that has the smallest last popped (key, run), and the state
of its next chunk: waiting for admission, admitted and waiting for an ARID, on
the bus, or landed and not yet visible. A late refill is a refill admitted or
picked after its leaf ran dry. All figures are taken over the middle 80% of
the root entries.

Root idle of the 64-byte case
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make trace-top-perf-64b`` runs the case of ``make test-top-perf-64b`` with
the event trace of ``dv/checkers/ibs_idle_trace.sv`` (plusarg
``+idle_trace=FILE``) and names the cause of every idle root cycle with
``dv/model/idle_trace.py``. The bench's own verdict on the case stays with
``test-top-perf-64b``. For every chunk after a run's first, the trace
records the raise of its request into the forecast tree, its pick, its AR,
its ``RLAST`` and its ``keys.avail``. The wait of a request is therefore
split into its time in the forecast tree (raise to pick) and in the
pick-ahead (pick to AR). A late refill is one picked after its leaf ran dry.

The figures below were measured by ``make trace-top-perf-64b`` and cover the
middle 80% of the root entries. The trace's window rate of 0.9942 is taken
over root entries, and the same simulation measured 0.9942 over the output W
beats, as ``test-top-perf-64b`` does without the trace.

.. list-table::
   :header-rows: 1

   * - Figure
     - ``trace-top-perf-64b``
   * - Idle root cycles in the window
     - 1,180 (0.577%), each with a dry leaf
   * - Idle, driest leaf's refill on the bus
     - 0.369%
   * - Idle, landed and not yet visible
     - 0.209%
   * - Idle, request in the forecast tree or in the pick-ahead
     - 0.000%
   * - Dry leaves, mean
     - 45.2 (35.8 with the request in the forecast tree, 0.2 picked, 8.9 on the
       bus, 0.4 landed)
   * - Leaf cell and root slots lost per cycle
     - 0.0050 and 0.0047
   * - Raise to pick, pick to AR, AR to ``RLAST``, ``RLAST`` to ``keys.avail``
     - 9,535.9, 10.9, 511.0 and 19.0 cycles mean over the 51,080 refills that
       land in the window
   * - Late refills
     - 6.3% (6.3% of the picks are dry)
   * - Refills of the leaves named at idle root cycles
     - 1,054, 84.9% of them late and 84.7% picked dry, 19,403 cycles mean
       from raise to pick
   * - Admission count A in the window
     - 31,178 to 32,142
   * - ARIDs in use, mean
     - 128.0

Requests wait about 9,500 cycles in the forecast tree, because the read side
runs at its capacity and every ARID is taken. The forecast order still picks
93.7% of the refills before their leaf runs dry, and no idle root cycle waits
on a request that has not reached the bus. The idle cycles that remain come
from leaves whose refill was picked late and is on the bus, and from keys that
have landed but are not yet visible. Of the 19 cycles from ``RLAST`` to
``keys.avail``, 10 are the wait for the chunk event after the last beat (see
Run drained alone).

The trace before the forecast tree, on the request classes, showed the root
idle in 2.707% of the window with 55.9 dry leaves. There the dry leaves'
refills were urgent refills raised at the free that left the leaf without a
chunk, after their run's request had waited for admission.

Agreement with the RTL
~~~~~~~~~~~~~~~~~~~~~~

The model's earlier order (``classes``) was compared with the RTL of that
order, before the forecast tree. The RTL column gives the figures of that RTL,
measured by the targets named. The current design no longer has that order,
so those figures cannot be measured again.

.. list-table::
   :header-rows: 1

   * - Figure
     - RTL
     - RTL target
     - Model (``make rate-model``)
   * - Window rate, 64-byte entries
     - 0.9729
     - ``test-top-perf-64b``
     - 0.9718
   * - Window rate, 16-byte entries
     - 0.9998
     - ``test-top-perf-16b``
     - 0.9980
   * - Leaf cell slots lost per cycle
     - 0.0270
     - ``trace-top-perf-64b``
     - 0.0282
   * - Root slots lost per cycle
     - 0.0217
     - ``trace-top-perf-64b``
     - 0.0202
   * - Idle, driest leaf's refill on the bus
     - 2.523%
     - ``trace-top-perf-64b``
     - 2.660%
   * - Idle, landed and not yet visible
     - 0.119%
     - ``trace-top-perf-64b``
     - 0.133%
   * - Idle, waiting for an ARID
     - 0.034%
     - ``trace-top-perf-64b``
     - 0.028%
   * - Idle, waiting for admission
     - 0.031%
     - ``trace-top-perf-64b``
     - 0.000%
   * - Late refills
     - 40.8%
     - ``trace-top-perf-64b``
     - 44.1%
   * - ARID loop
     - 515.9 cycles
     - ``test-top-perf-64b``
     - 512.2 cycles
   * - Raise to admission, admission to AR
     - 7,213 and 598 cycles
     - ``trace-top-perf-64b``
     - 7,789 and 1,269 cycles

The margin of agreement is 0.005 on the window rate, 0.15 points of the
window on each idle cause, 0.0015 per cycle on the lost slots and 4 points on
the late refills. The model's requests wait longer in the read scheduler and
its ARID loop is 3.7 cycles shorter, because an ARID never waits for a burst in
the model, while the RTL has an ARID free and no burst waiting in 12.2% of the
window. Those two figures are outside the margin and are not used to compare
orders. At 16 bytes the root of the RTL is idle in 0.02% of the window
(``test-top-perf-16b``) and that of the model in 0.20%, mostly with the driest
leaf's refill on the bus.

Forecast order
~~~~~~~~~~~~~~

.. list-table:: Forecast order with a pick-ahead of four, ``make rate-model``
   :header-rows: 1

   * - Configuration
     - Rate
     - Late refills
     - ARID loop
     - Largest A
   * - 64-byte entries, 4,096 runs of 62 (``forecast_64b``)
     - 0.9708
     - 47.7%
     - 512.0
     - 31,440
   * - 32-byte entries, 4,096 runs of 62 (``forecast_32b``)
     - 0.9823
     - 26.4%
     - 502.1
     - 21,751
   * - 16-byte entries, 4,096 runs of 62 (``forecast_16b``)
     - 0.9828
     - 25.5%
     - 501.2
     - 16,251
   * - 200 runs of 320, 64-byte entries (``forecast_200runs``)
     - 0.8157
     - 0.0%
     - 628.9
     - 11,424
   * - 64 runs of 1,000, 64-byte entries (``forecast_64runs``)
     - 0.3086
     - 0.0%
     - 789.0
     - 10,336
   * - Every key equal, 4,096 runs of 24 (``forecast_equal``)
     - 0.0227
     - 0.0%
     - 765.8
     - 32,768
   * - Presorted disjoint runs, 4,096 runs of 24 (``forecast_presorted``)
     - 0.0227
     - 0.0%
     - 765.8
     - 32,768

The forecast order does not reach 0.99 at any entry size, and at 16 bytes it
falls below the current order (0.9980). Runs that hold no chunk go to the urgent
queue, which is served ahead of the forecast tree, so once the read side is
behind, every ARID serves dry runs in the order they ran dry and the forecast
order is not used. The read side stays behind at 64 bytes, because 128
bursts of four entries per 512-cycle loop carry exactly 1.0 entries per cycle
and every run starts the merge with a second chunk still owed. A deeper
pick-ahead (``forecast_64b_pick16``, 0.9707) and a forecast pick in every
cycle (``forecast_64b_every_cycle``, 0.9708) change nothing.

With every key equal and with presorted runs the model gives 0.0227 entries
per cycle, above the limit of 0.014733 that Run drained alone derives and
the 0.0147 that the RTL measures. The difference was not traced. A likely reason is that the tree FIFOs on the drained run's path
already hold some of its entries when the root reaches it.

The requests of the 200-run and 64-run jobs are picked within a cycle of being
raised (no late refills), so the order does not limit them. The 64-run job
uses leaves 0 to 63 and passes through two boundary channels, which the
predictor holds to 0.4 entries per cycle together. In the 200-run job the
driest leaf has its next chunk on the bus in 14.4% of the window, because a
run can have only two chunks staged or in flight.

The following changes were tried in the model.

.. list-table::
   :header-rows: 1

   * - Change
     - 64 bytes
     - 32 bytes
     - 16 bytes
   * - A run that holds no chunk stays in the forecast tree and is admitted
       without the A check (``dry_in_order_*``)
     - 0.9936
     - 0.9987
     - 0.9988
   * - The leaf records a request for a dry pair at admission without a compare
       slot, as it does a tile end (``forecast_64b_dry_skip``)
     - 0.9871
     - (not run)
     - (not run)

The first change reaches 0.99 at every entry size and needs no memory
beyond the forecast tree and the account table. The urgent queue is kept for
first chunks. While A holds the forecast head back, a run that holds no chunk
must still be picked (the model takes the smallest such run), or a full pool
could stop the job. With the full pool A never reached its limit with this
change (largest A 32,089 at 64 bytes). With the pool cut to 28,672 lines
(``dry_in_order_small_pool``) A reaches it, that path is taken, the job
completes and the 64-byte rate falls to 0.9617. Late refills fall to 6.8% at 64 bytes and 1.7% at
32 and 16 bytes. The 200-run, 64-run, all-equal and presorted figures are the
same as with the forecast order.

Limitations
~~~~~~~~~~~

The model leaves out the output assembler and write back-pressure, payload
bank conflicts, the line supply rate of one line per cycle into the supply
register, ``SLVERR`` retries, R interleaving, the slots of the fill sweep, the
pops that a shallow cell's read does not see, and the forecast tree's group
pass-over and replay time. Each configuration runs one seed. The RTL rates of
both forecast designs are given under Dry runs and in the design review
(row F4).
