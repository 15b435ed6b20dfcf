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
run's next chunk is requested when one of its key halves has been popped, and
an admission count keeps the requests within the pool. The key column check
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
     - Per-run account, admission count A, request classes and the refill output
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
``lines - 1`` once, so no sweep is needed, and returned lines go into a FIFO
of ``lines`` words in ``ibs_ram_1r1w``. Each FIFO word is the 15-bit line
number (the pool's own width) with its SECDED code. Once the counter is
spent, lines come from the FIFO. One line per cycle moves into a 32-line
supply register, which offers its four oldest lines and its count on
``alloc``. The read scheduler takes up to four lines per cycle from the front
of it.

A corrected FIFO word pulses ``evt.free_corr``. An uncorrectable one is not
handed out and ends the job with ``UNIT_STAGING``, ``ERR_FREE_ECC``, run 0 and
offset 0.

After a job whose tree has sent its end (``tree_end``) without a stop or
flush, staging waits until every popped entry has been read and no return is
in flight, and then counts the free lines: unused fresh lines, FIFO words,
supply lines and a line in flight between them. If the count is not the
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

A run's requests come from two places. When a run's first chunk arrives and
is not its last, staging raises the request for its second chunk. When a
half is freed and its chunk was not the run's last, staging raises the
request for the next one. Every request goes through admission.

Admission
---------

Staging keeps a per-run account in a table of ``2**LEVELS`` words: h, the
run's chunks admitted and not yet freed, and ``done``, set once the run's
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
With the credits a run holding its next chunk is charged L plus the lines
still held in its current chunk, as the architecture's count has it.
Without them ``make test-top-perf-64b`` measured 0.9624 entries per cycle over
the steady-state window, with a 530.8-cycle ARID loop and ARIDs returned 17.6
cycles before a request was admitted for them. With them it measures 0.9730
and a 515.9-cycle loop (see the read scheduler page). At 16 bytes A stays far
below the pool and the credits change nothing.

The account changes in one pipeline, one event per cycle:

.. list-table::
   :header-rows: 1

   * - Event
     - Account
     - A
   * - Half freed, not the run's last, h was 1
     - h stays 1, the request is admitted at once and sent as urgent
     - unchanged
   * - Half freed, not the run's last, h was 2
     - h = 1, the request waits
     - minus L
   * - Half freed, the run's last chunk
     - h minus 1, ``done`` set
     - minus L
   * - First chunk of a run, not its last
     - unchanged, the request waits
     - unchanged
   * - Chunk event with count 0 (a run with nothing to merge)
     - h = 0, ``done`` set
     - minus L
   * - Waiting request admitted
     - h plus 1
     - plus L
   * - Admitted request dropped by the read scheduler (``refill.drop_valid``)
     - h minus 1
     - minus L

A waiting request is admitted only while A + L stays at or below the pool
size. A run that holds no chunk is always admitted, because it is still
charged one chunk. Lines in use therefore never exceed A less L for every run
holding none, and such a run finds its lines in the pool. The account is read
two cycles after the event is picked, and the two writes still on their way
to the table are forwarded. A free comes from a pop and cannot wait, so it
takes the pipeline in its cycle. Drops, first chunks and admissions wait in
that order. First chunks and drops cannot be held back and come in bursts
(every run's first chunk at job start, drops as short runs end), so each
waits in a queue of ``2**LEVELS`` entries in ``ibs_ram_fifo``. A run has one
first chunk per job and at most one dropped request outstanding.

Waiting requests are kept in four queues in ``ibs_ram_fifo``. A request
enters the fresh queue, and it moves to one of three older queues once it has
waited 512 cycles (a read latency), by the keys staged in the run's other
half when it was raised: 0 or 1, 2, and 3 or 4. Admission takes the head of
the fresh queue first and then the older queues in that order. Every queue
holds ``2**LEVELS`` requests, because a run waits with at most one.
A request raised by a free reaches the head of the fresh queue about four
cycles after the free has given back its lines. During those cycles the older
queues are admitted only while room is left for the raised requests, so that
they do not take the lines ahead of it. Admitted and urgent requests leave on
``refill`` through a FIFO of ``2**(LEVELS+1)`` entries in ``ibs_ram_fifo``,
one for every run and key half, because an urgent request raised by a pop
cannot wait.

``pool_at_limit`` is high in every cycle in which a waiting request is held
back because admitting it would take A past the pool (A + L above the pool
size, or above it less the lines of requests raised in the last four cycles).
The top-level cover point for the pool at its limit samples it, and the bound
checker prints the number of such cycles at the end of a simulation.

Promotions
----------

A free that finds the run's other half empty while the run still holds an
admitted chunk (which therefore has not arrived) also sends a promotion of
that chunk on ``refill`` with ``promote`` set and ``half`` naming the half
the chunk will fill. The chunk's refill can still be waiting in the read
scheduler's normal queue, and the promotion lets the read scheduler issue it
at once (see the read scheduler page). A promotion changes no account and
is not admitted. Promotions wait in an 8-entry queue of their own, which drops
a promotion when full, and they go out ahead of the other requests. A request
that has been offered on ``refill`` and not yet taken stays on the port until
it is taken.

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
account table over ``2**LEVELS`` cycles. ``job.stg_idle`` stays low during
the sweep and while any payload write, normalizer stage, delayed chunk event,
free-list write or account event is in flight, or a request waits in the
refill FIFO. Payload and key contents are not cleared. The integrity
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
     - ``u_staging.u_pay.g_bank[b].u_ram.g_model.mem[a]``
     - two data bits of quarter q, inside bits ``137 x q`` to ``137 x q + 127``
   * - ``FREE_ECC`` (staging)
     - ``u_staging.u_pool.u_list.g_model.mem[a]``
     - two of the data bits 0 to ``log2(lines) - 1``
   * - ``KEY_ECC`` (merge tree)
     - ``u_staging.u_keys.g_par[p].g_pos[q].u_ram.g_model.mem[a]``
     - two of the data bits 0 to 149

Every SECDED codeword holds its data in the low bits, the Hamming bits above
them and the overall parity bit at the top.

For ``PAY_ECC``, take the line from the beat: ``u_staging.beat.line`` while
``beat.valid``, ``beat.ready`` and ``beat.line_valid`` are high. Then ``b`` is
the line modulo 8 and ``a`` the line divided by 8. The bank queue writes the
word within a few cycles of its beat (watch ``u_pay.g_bank[b].u_ram.we``).
Flip bits in a quarter of the entry you mean to fail. Its read returns
``rsp_err``, and staging reports ``PAY_ECC`` with the run and offset that the
output assembler sends with the read. The other entries of the line read
without an error.

For ``FREE_ECC``, watch ``u_staging.u_pool.u_list.we`` and ``waddr`` (a
returned line being written). A word is read once, when the fresh lines are
spent and the FIFO reaches it, so the fault is seen only in a job that uses
more lines than the pool holds (at full size, more than 32,768 lines in all).
The read ends the job with ``FREE_ECC``.

For ``KEY_ECC``, ``p`` is ``run[0]``, ``q`` is the key position
``4 x half + slot`` and ``a`` is ``run[LEVELS-1:1]``. The keys of a beat are
written ``KEYNORM_LAT + 1`` cycles after the beat is accepted and can be read
one cycle later, so the flip must follow the write closely. Choose a slot that
holds an entry of the run, because only those are read. The merge tree
decodes the codeword and reports ``KEY_ECC``.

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
       request, and the line count after each drained job. Further cases: a key
       half released by its last pop before any payload read, a line never
       returned (``LINE_LOST`` with the count found), admission with every
       run's second chunk raised (exactly (lines - E - 4 x runs) / 4 admitted
       at 64 bytes, a freed half of a run holding two chunks admitting that
       run's own request first, a run holding none served as urgent, a drop
       admitting the oldest waiting request), a single and a double flip in a
       payload line at every entry size (the double flip reported once, by its
       own entry, with run and offset), a corrected and an uncorrectable
       free-list word (``FREE_ECC``), resume seeds, bank queue backpressure,
       one beat in and one read out per cycle at 16 bytes, and a reset
       mid-traffic. The bench counts the promotions it receives and ignores
       them. It does not check which run or half a promotion names, so that
       check rests on ``test-read`` (promotions against queued refills, with
       the skipped refills counted) and on the top-level data checks.
   * - ``formal-pool``
     - SymbiYosys on ``ibs_staging_pool`` with 8 lines and an 8-line supply,
       every input free except that the read side takes at most the offered
       count and returns only lines in use (``dv/formal/staging``). It asserts
       that no line is handed out while in use or twice in one take, and that
       when four lines are free and nothing is taken, four are offered within
       8 cycles. It is a bounded check of 12 cycles from reset (``abc
       bmc3``), which covers the fresh lines and the first returns but not a
       FIFO that has wrapped. An unbounded run with ``abc pdr`` was stopped
       undecided after 20 minutes.

The bound checker ``dv/checkers/ibs_staging_chk.sv`` runs in every top-level
test. Besides the handshake and latency rules it keeps its own bitmap of the
lines in use from the allocation and return events and asserts that no line
is handed out while in use and none is returned while free. It also asserts
that A never exceeds the pool, that the lines in use never exceed A, that
the entries between a leaf pop and their read never exceed E, and that the
request FIFO never overflows. The bitmap check is the simulation mirror of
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
can have at most two chunks staged or in flight, so it is merged at about 8
entries per read round trip, 0.016 entries per cycle at 500 cycles of
latency. This is a limit of the design.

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
       forecast pick every two cycles.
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
``test-top-perf-64b``. The trace shows the following chain.

#. The root is idle in 5,652 cycles of the window (2.707%), almost all single
   cycles (4,637 of 1 cycle, 445 of 2, 41 longer, none above 4). 4,533 of them
   follow a root item that popped nothing.
#. The leaf cell is saturated. Every root entry needs one leaf pop, and the
   leaf cell also spends a slot on every request that it defers because one run
   of the pair is dry. It loses 0.0270 slots per cycle, so it uses 0.9729 +
   0.0270 = 1.0000 slots per cycle. Cells 3 to 7 lose none, and the root loses
   0.0217.
#. On average 55.9 leaves are dry. Each dry leaf's channel is asked for an
   entry about 0.973 x 2 / 4,096 times per cycle, which gives the 0.027
   deferrals per cycle. The root rate is therefore close to
   1 / (1 + 2 x dry leaves / 4,096), and 0.99 needs fewer than about 20 dry
   leaves.
#. For 52.0 of the 55.9 dry leaves the next chunk is on the bus. The leaves
   named at idle root cycles got that chunk as an urgent refill (98.6%) at the
   free that left them without a chunk. Their run's request had waited
   16,702 cycles on average from its raise until then, because A stays at the
   pool (32,712 to 32,768 in the window). The urgent refill reaches its AR in
   26 cycles, and the leaf stays dry for the 511 cycles on the bus and the 19
   cycles to ``keys.avail``. 40.8% of the refills that land in the window are
   admitted after their leaf ran dry.

The breakdown of ``dv/checkers/ibs_perf_chk.sv`` ("no free ARID" 1.62%,
"refill in flight" 1.09%) names conditions that hold somewhere in the tree
in those cycles, not the chain above. The ARID wait of the dry leaves' own
refills is short.

Agreement with the RTL
~~~~~~~~~~~~~~~~~~~~~~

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
per cycle, above the stated limit of about 0.016. The difference was not
traced. A likely reason is that the tree FIFOs on the drained run's path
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
pass-over and replay time. Each configuration runs one seed. The forecast figures are the
model's only, because no RTL of that design has been measured.
