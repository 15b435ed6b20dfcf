Staging buffer and key normalizer
=================================

The staging buffer (``ibs_staging``) holds every run's two chunk halves while
they are merged. Each R beat from the read scheduler is written into the
payload banks with SECDED, and its entries pass through a four-lane key
normalizer (``ibs_key_norm``) into the run's key slots. The leaf cell reads
the key slots, the output assembler reads the payload, and staging releases a
half to the read scheduler once both have finished with it. The key column
check (``ibs_key_check``) is the combinational part of descriptor validation
that the job engine uses for the key columns.

The unit is split into four modules.

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ibs_staging``
     - Normalizer instance, chunk event delay, refill queues, error and event outputs
   * - ``ibs_staging_pay``
     - Payload banks, write queues, read pipeline with SECDED correction
   * - ``ibs_staging_keys``
     - Key slot banks with their encoders and read muxes
   * - ``ibs_staging_half``
     - Per-half chunk numbers, per-half use counts, release detection, clearing sweep

You must build with ``LEVELS`` of at least 3, because the payload bank select
uses run bits 2 to 0.

Payload banks
-------------

A run's half holds four 512-bit words, and every 128-bit quarter of a word
carries its own (137,128) SECDED code, so a stored word is 548 bits. The word
of an entry follows from the entry size: a 16-byte entry is always in word 0,
a 32-byte entry in word ``slot / 2`` and a 64-byte entry in word ``slot``.
Beat ``b`` of a chunk is written to word ``b``.

There are eight single-port banks of ``2**LEVELS`` words. The bank and the
address within it are formed as follows.

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - Bank
     - ``{run[2], (word + run[1:0]) mod 4}``
   * - Address
     - ``{run[LEVELS-1:3], run[1:0], half}``

The beats of one burst land in different banks, and because the run bits take
part in the select, 16-byte jobs (one word per half) still spread over all
eight banks.

Payload reads have priority and are accepted in every cycle. Each bank has a
write queue of four slots. An arriving beat goes into a free slot of its
bank's queue, or into the slot that already holds the same word, so one word
is never queued twice. A bank writes one queued word in every cycle in which
it is not read. ``beat.ready`` is low only while the arriving beat's bank queue
is full, and during reset.

Because reads have priority, a word can still be queued when its entry is
read. The read therefore compares its address with the queue of its bank and
takes the queued word when one matches.

The read pipeline returns the corrected word on ``pay.rsp_valid`` exactly
``PAYLOAD_RD_LAT`` (4) cycles after the request:

#. bank read and queue compare,
#. RAM or queue word selected,
#. four quarters decoded,
#. response registered.

Every response carries ``rsp_offset``, the entry's offset in its run
(``4 x chunk + slot``, from the chunk number the half holds). Only the
quarters that hold the requested entry are judged, so a fault is reported
with its own entry and counted once even though every entry of the word reads
it.

.. list-table::
   :header-rows: 1

   * - Entry size
     - Quarters of slot s
   * - 16 bytes
     - s
   * - 32 bytes
     - 2 x (s mod 2) and 2 x (s mod 2) + 1
   * - 64 bytes
     - 0 to 3

An uncorrectable quarter of the entry sets ``rsp_err``. One cycle after the
response, staging pulses ``evt.ecc_pay_uncorr`` and reports ``UNIT_STAGING``,
``ERR_PAY_ECC``, the run and the same entry offset on ``err``. An entry with
only corrected quarters pulses ``evt.ecc_pay_corr`` instead. Reads do not
write the corrected word back.

Key slots
---------

Each run has eight key positions (``4 x half + slot``). They sit in sixteen
1R1W banks of ``2**(LEVELS-1)`` codewords of 141 bits, one bank per run parity
and position, addressed by ``run[LEVELS-1:1]``. A beat writes up to four
positions of one run, and a leaf read touches at most two positions of the
even run and two of the odd run, so no bank ever sees two reads or two writes
in one cycle.

The normalizer takes the beat in the cycle it is accepted (cycle t) and
delivers its keys in t + 3. They are encoded with (141,132) SECDED and loaded
into the write register of each bank they go to, and the bank writes them at
the end of t + 4, so a read issued in t + 5 returns them. Every bank has its
own write register and its own copy of the entry size, because a flop that
drove the address or data pins of all sixteen banks would miss the clock
period. Reads return raw codewords ``KEYSLOT_RD_LAT`` (2) cycles after
``rd_en``. If both positions of one run are equal, the same codeword is
returned twice.

A chunk event is forwarded to ``keys.avail`` exactly ``KEYNORM_LAT + 2`` (5)
cycles later, which covers a last beat accepted in the same cycle as the
event. ``avail_first`` is ``4 x half + first``, ``avail_chunk`` is the
event's ``number`` and ``avail_eot`` is always 0. In run formation the run
former writes the key slots through the same bank registers, and
``keys.avail`` repeats its ``rf.avail`` one cycle later.

Resume seeds
------------

A beat with ``beat.seed`` set carries the seed entry of a resumed run in slot
``seed_slot``. Its keys are normalized like those of any beat, and three
cycles later the key of the seed slot's lane goes to the integrity checker on
``seed`` with the beat's run. A beat with ``seed_only`` set belongs to a burst
read only for its seed, so neither its payload nor its keys are written.

The checker can hold seeds back. A beat with ``seed`` set is taken only while
``seed.ready`` is high, which is the one case besides a full bank queue in
which ``beat.ready`` is low. The seed therefore leaves staging at most
``KEYNORM_LAT`` cycles after its beat, and two cycles before the chunk event
of that beat could reach ``keys.avail``. The read scheduler must send the seed
beat no later than the last beat of the run's first chunk.

Half release
------------

Each chunk event writes its ``number`` into the half it fills. The chunk
number gives the entry offset of every payload response (``chunk x 4 + slot``),
also in a resumed job. Staging also counts the chunk events of each run, from
0 at every job, and the low eight bits of that count serve as a tag that tells
the current chunk of a half from the previous one. The tag does not use the
received chunk number, so the release logic does not depend on it.

Each payload read and each key pop adds one to the use count of its half, and
a count that reaches the half's valid count marks that side done. The half is
released when the second side is done, whichever that is. The two sides keep
separate tables and each reads the other's done table, so a release is issued
exactly once even when both sides finish within two cycles of each other. A
half whose chunk carried ``last`` is not sent back, because the run has no
chunk left to read. Every other release becomes a refill request with
``urgent`` set when the run's other half holds no unpopped key.

Releases enter one of two 32-entry queues (one per side), which feed a
registered ``refill`` output at one request per cycle. A full queue is not
expected, because each half can be pending only once and the read scheduler
takes one request per cycle. The bound checker asserts that no queue
overflows.

The tables below are kept per half, each as a 1R1W bank of ``2**LEVELS``
words per half.

.. list-table::
   :header-rows: 1

   * - Table
     - Bits
     - Written by
     - Read by
   * - Chunk count per run
     - 8
     - chunk events
     - chunk events
   * - Chunk held, payload view
     - 41
     - chunk events
     - payload reads
   * - Chunk held, key view
     - 13
     - chunk events
     - pops
   * - Payload use count
     - 12
     - payload reads
     - payload reads
   * - Key use count
     - 12
     - pops
     - pops
   * - Keys done
     - 9
     - pops
     - payload reads
   * - Payload done
     - 9
     - payload reads
     - pops

Every table sits in its own ``ibs_staging_table`` with registered read and
write ports and its own copy of the sweep flag, so no flop drives the pins of
two tables. Requests are registered once on entry as well, and a table word
is read two cycles after its request. A write lands two cycles after the
cycle in which it is formed, so each side forwards the two writes of its own
table that a read can miss, and reads the other side's last two done writes
the same way.

Flush and reset
---------------

``job.flush`` and reset start a sweep that clears every half-state table over
``2**LEVELS`` cycles. ``job.stg_idle`` stays low during the sweep and while any
payload write, normalizer stage, delayed chunk event or refill request is in
flight. Payload and key contents are not cleared. The integrity checker's
last-key table is cleared by a sweep of the same length from the same events,
and relies on ``stg_idle`` to keep the next job from starting before its
sweep ends.

Planting faults
---------------

A testbench can plant an uncorrectable error in a staging word by flipping two
bits of one codeword in the memory array of a RAM model. The models exist in
every simulation build, because only the layout build (``IBS_ASAP7``) maps the
banks to macros. The paths below are relative to the ``ibs_top`` instance.
Sample ``we`` and the address of the RAM at a falling clock edge, where they
are stable and name the write of the coming rising edge, and flip the bits at
the next falling edge. Every read at a later rising edge returns the damaged
word.

.. list-table::
   :header-rows: 1

   * - Code
     - Memory word
     - Bits to flip
   * - ``PAY_ECC`` (staging)
     - ``u_staging.u_pay.g_bank[b].u_ram.g_model.mem[a]``
     - two data bits of quarter q, inside bits ``137 x q`` to ``137 x q + 127``
   * - ``KEY_ECC`` (merge tree)
     - ``u_staging.u_keys.g_par[p].g_pos[q].u_ram.g_model.mem[a]``
     - two of the data bits 0 to 131

Every SECDED codeword holds its data in the low bits, the Hamming bits above
them and the overall parity bit at the top.

For ``PAY_ECC``, ``b`` and ``a`` follow from the run, half and word by the
payload bank table, and the bank queue writes the word within a few cycles of
its beat. The read of the entry that owns the quarter (see the table of
quarters) returns ``rsp_err``, and staging reports ``PAY_ECC`` with that
entry's run and offset. ``test-staging`` plants its payload faults this way.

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

Run ``make lint-keynorm lint-staging test-keynorm test-staging``. The staging
unit is linted through a harness (``dv/unit/staging/ibs_staging_lint.sv``)
that drives its interfaces from ports, at ``LEVELS`` = 12 and 8.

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
     - Random runs with 16-, 32- and 64-byte entries, interleaved bursts with
       shuffled beats, short first and last chunks and an empty run. Key
       codewords decoded against the reference model, payload words, avail
       fields, urgent flag, and one refill per released half after its last
       use. Last pop from three cycles before to three cycles after the last
       payload read, and a half read entirely before its keys are popped.
       A key read in the cycle its ``avail`` arrives, after a beat and chunk
       event in one cycle. Bank queue backpressure with reads of still-queued
       words. Entry offsets on every payload response and chunk numbers on
       ``avail``. Single and double payload flips, planted in the bank array,
       with 16- and 32-byte entries reported only by the entry that owns the
       damaged quarter.
       Seed keys of every entry size from a first chunk's beat and from
       seed-only bursts (which must leave the half's payload and keys as they
       were), and a seed beat held while ``seed.ready`` is low. Reset during
       traffic.

``test-staging`` runs the bench at ``LEVELS`` = 8 and at ``LEVELS`` = 12. Its
16-byte rate case sends one beat and one payload read in every cycle, to runs
in random order, for as many cycles as there are runs (256 and 4,096). It
reports ``MEASURE staging_16b_rate``, with a target of 1.0 beats per cycle and
no stall. Both sizes measure 1.000.

Timing
------

The unit is synthesized on its own at ``LEVELS`` = 12 through its lint
harness, which gives it plain ports:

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
the job engine instead, and they have not been timed there. ``rd_chan`` comes
from the merge tree and reaches the address pins of all sixteen key slot
banks. A registered copy per bank would add a cycle to ``KEYSLOT_RD_LAT``,
which the merge tree's refill timing depends on, so it is left as it is.

Limitations
-----------

The use counts tell chunks apart by an eight-bit tag, which is safe because
consecutive chunks in one half differ by two.

Rate model
----------

``dv/model/rate_model.py`` is a cycle-stepped model of the read loop and the
payload pool, written from the architecture and not from the RTL. You run it
with ``make rate-model BUILD=<dir>``, which is not part of CI because it takes
several minutes per configuration.

The model keeps 4,096 runs of 64 entries (262,144 entries), the 128 ARIDs, an
R channel that carries one 64-byte beat per cycle after a 500-cycle latency,
and the pool of 32,768 lines with the admission count A (E = 9,800). Keys are
uniform random 8-byte values, and every entry carries its rank in the merged
order, so the root needs no compare. The tree is modelled as its FIFOs (depth
8 in cells 1 to 7, depth 2 below) with the refill times of the tree timing
(4 cycles in the deep cells, 7 below the boundary, 10 from the leaf) and two
releases per boundary channel in any 10 cycles. A request is raised when the
last key of a key half is popped into the tree, and the first chunks are
requested as run-table entries arrive, 4 per cycle from cycle 1,010.

Requests wait in an urgent queue (runs that hold no line) and in class queues,
and the order decides which class head is tried first. A class head that is
not admissible is passed over in favour of the next class, never searched
behind. The orders compared are:

.. list-table::
   :header-rows: 1

   * - Order
     - Rule after the urgent queue
   * - ``recent``
     - Requests raised within the last 500 cycles, then older requests by the
       number of keys staged or in flight when they aged (0 to 4), as the
       architecture states
   * - ``fifo``
     - One queue in the order the requests were raised
   * - ``staged``
     - By keys staged or in flight when the request was raised
   * - ``staged-refile``
     - As ``staged``, and the request is queued again in its new class at
       every pop of its run

A late refill is a chunk, other than a first chunk, whose leaf the tree asked
for a key before the chunk landed. Rate, late refills and the ARID loop (AR to
the next AR on the same ID) are taken over the middle 80% of the output. Max A
is the largest admission count seen, against the pool of 32,768 lines.

.. list-table:: Random keys, ``make rate-model``
   :header-rows: 1

   * - Entry
     - Order
     - Rate
     - Rate, whole output
     - Max A
     - Late refills
     - ARID loop
   * - 64 bytes
     - ``recent``
     - 1.0000
     - 0.9566
     - 32,346
     - 10.4%
     - 516.2
   * - 64 bytes
     - ``fifo``
     - 1.0000
     - 0.9566
     - 32,346
     - 7.5%
     - 516.2
   * - 64 bytes
     - ``staged``
     - 1.0000
     - 0.9566
     - 32,346
     - 7.5%
     - 516.2
   * - 64 bytes
     - ``staged-refile``
     - 1.0000
     - 0.9566
     - 32,346
     - 8.2%
     - 516.2
   * - 16 bytes
     - ``recent``
     - 1.0000
     - 0.9575
     - 17,346
     - 7.7%
     - 517.2
   * - 16 bytes
     - ``fifo``
     - 1.0000
     - 0.9575
     - 17,345
     - 2.0%
     - 517.2
   * - 16 bytes
     - ``staged``
     - 1.0000
     - 0.9575
     - 17,345
     - 2.0%
     - 517.2
   * - 16 bytes
     - ``staged-refile``
     - 1.0000
     - 0.9575
     - 17,345
     - 1.8%
     - 517.2

The model's tree forgives late refills more than the RTL tree does. With the
payload halves fixed per run and a refill raised when a half's last entry
leaves the root (``--fixed``), the model gives 0.9951 at 64 bytes (36% late
refills) and 0.9980 at 16 bytes (28%), where ``test-top-perf-64b`` measured
0.9629 on that design. Read the rate column as an upper bound and compare the
orders by their late refills.

No order brings late refills under 1%, because the ARID pool runs full. Every
free ARID is taken in the cycle it returns, and the loop of 516 to 517 cycles
allows at most 128 x 4 / 516.2 = 0.992 entries per cycle at 64 bytes and
0.990 at 16 bytes. The window rate of 1.0000 is drawn partly from the tree and
staging, which the read side refills more slowly than the root empties them.
0.99 is therefore reached only if the ARID loop stays within 517 cycles, and
requests then wait for an ARID, not for pool space. At 64 bytes A comes within
422 lines of the pool, at 16 bytes it never comes near it.

Serving recent requests first raises late refills by 3 points at 64 bytes and
by 6 points at 16 bytes against ``fifo``, because with random keys the recent
requests are those with four keys still staged. With every key equal (24
entries per run, 64 bytes) ``recent`` gives 0.0218 entries per cycle and
``fifo`` and ``staged`` 0.0207, so there the rule gains 5%. Presorted
disjoint runs merge in the same order as equal keys, and the model gives them
the same figures (``--keys presorted``).

Two rules of the request queues were found necessary in the model, because
without either the job hangs with A at the pool:

* A waiting request whose run pops its last staged key, with no chunk in
  flight, must move to the urgent queue. Popping that key frees a key half,
  but a run that has already asked for its last chunk raises no new request,
  so the waiting request is the only one left. With ``--no-promote`` a
  4,096-run job of 16 entries per run (64 bytes) stops after 21,549 of its
  65,536 entries.
* A request in the urgent queue whose run has taken lines since it was queued
  (both halves were free, and the other request was served first) must leave
  the urgent queue for a class queue. Left at the head it is not admissible
  and blocks every urgent request behind it. With ``--keep-urgent`` the same
  job stops after 10,538 entries.
