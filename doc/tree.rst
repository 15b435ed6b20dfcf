Merge tree
==========

The merge tree turns the staged keys of up to ``2**LEVELS`` sorted runs into
one stream in (key, run) order. It has one cell per level. Cell 1 is the root,
cell ``LEVELS`` is the leaf and reads the staging key slots, and every cell in
between keeps the input FIFOs of its level in one shared memory. The design
follows "Large Utility Sorting on FPGAs", sections II.C to II.G: logical FIFOs
in shared RAM, refill requests passed from cell to cell, finished flags, a
speculative compare and a predicting boundary stage between deep and shallow
levels.

The unit is ``ibs_tree`` (``rtl/tree.f``). It instantiates ``ibs_tree_cell``
once per level, an
``ibs_tree_store`` beside every cell except the leaf, an
``ibs_tree_leaf_src`` with its run tables in ``ibs_tree_leaf_table`` beside
the leaf and one ``ibs_stall_predictor`` between cell ``DEEP_LEVELS`` and cell
``DEEP_LEVELS + 1``. The job state, the per-level copies of the job controls
and the idle flag are kept in ``ibs_tree_ctrl``, and the fault mark on the
output and the error and event registers in ``ibs_tree_report``, so that
``ibs_tree`` itself holds only wiring.

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``job``
     - ``ibs_job_if.tree``
     - ``start``, ``stop``, ``flush``, ``cfg.num_runs``, ``cfg.opcode`` in, ``tree_idle`` out
   * - ``keys``
     - ``ibs_keyslot_if.tree``
     - Key slot reads, frees (``pop_*``) and arrivals (``avail_*``)
   * - ``out``
     - ``ibs_tree_out_if.tree``
     - One entry per ``req`` pulse, then one entry with ``fin`` set
   * - ``pop``
     - ``ibs_pop_if.tree``
     - Every leaf pop with its run, position, entry offset and corrected key
   * - ``err``
     - ``ibs_err_if.src``
     - ``KEY_ECC``, ``TREE_PARITY`` and ``TREE_TABLE`` faults
   * - ``evt``
     - ``evt_t``
     - ``ecc_key_corr``, ``ecc_key_uncorr``, ``tree_parity``, ``tree_table``, ``pred_hold``, ``tree_defer``

Parameters are ``LEVELS`` (12 product, 8 layout, 3 formal), ``DEEP_LEVELS``
(7, 7, 1) and ``KEY_W`` (132, 132, 4).

A cell keeps its decision logic in ``ibs_tree_cell`` and the rest in
submodules:

.. list-table::
   :header-rows: 1

   * - Module
     - Job
   * - ``ibs_tree_cell_admit``
     - Fill sweep, request queue, retry queues, admission and the read channel copies
   * - ``ibs_tree_cell_cmp``
     - Pair compares of stage C1 and the head selection
   * - ``ibs_tree_cell_pend``
     - Pops that the read of the item in stage C2 did not see
   * - ``ibs_tree_cell_flight``
     - Retries on their way to stage C2 and to the next wake, and the sweep visits still due
   * - ``ibs_tree_cell_table``
     - Owed counts, queued, exhausted and tile-end flags of every channel
   * - ``ibs_tree_cell_out``
     - Push, refill and fault registers, and the push channel copies

Entries and storage
-------------------

A tree entry is ``{parity, key, run, tag, pos, fin, eot}``, which is
``KEY_W + LEVELS + 24`` bits (168 in the product). The field offsets are the
``ENT_*`` constants of ``ibs_pkg``. The tag is the 18-bit payload tag that
staging stores with the key under the key slot's SECDED, and ``pos`` is the
3-bit position of the key slot the entry came from. The tag passes through
every cell as data and takes no part in the compare. Parity is even parity
over the rest of the entry, tag included. It is written with every stored
entry and checked when the entry is popped.

Cell k owns the ``2**k`` input FIFOs that cell k+1 pushes into. Cells 1 to
``DEEP_LEVELS`` have depth 8, the others depth 2. Each store splits its FIFOs
over ``ibs_ram_1r1w`` banks by input side (even or odd input) and by slot
modulo 4 (depth 8) or modulo 2 (depth 2). A read therefore fetches the first
three (deep) or two (shallow) entries of both inputs in one cycle, while the
single push of the cycle goes to one bank.

The read pointers, counts and finished flags of a store, and the owed counts
and queued and exhausted flags of a cell, take one of two forms chosen by
table size. A table of at most 256 entries (``TABLE_MAX`` in ``ibs_tree``)
is a flop array read in the same cycle. A larger table is held in
``ibs_tree_table`` register files with a registered read, as described in
`Store and cell tables`_. In the product build that is the store of cells 9
to 11 (one entry per input, 512 to 2,048) and the channel tables of cells 10
to 12 (1,024 and 2,048 channels). The layout and formal builds have flop
tables only. In the flop form a push is counted at the end of its write
cycle, so a read never sees a slot whose write collides with it and no bypass
is needed.

Requests and the cell pipeline
------------------------------

A request to cell k names output channel c, whose inputs are 2c and 2c+1. In
every cycle the cell admits one item into its pipeline, in this priority:

#. the fill sweep, which visits every channel once per job,
#. a retry from the requeue queue,
#. a retry from the wake queue,
#. a request from the cell above (from ``out.req`` at the root).

In run formation (``OP_RUNFORM``) every cell except the root puts the request
ahead of the two retry queues. A request for a channel that is past its tile
end (see `Finished entries and tile ends`_) is recorded at admission without
entering the pipeline, and a retry takes the slot in the same cycle.

.. list-table::
   :header-rows: 1

   * - Stage
     - Internal cell
     - Leaf
   * - R
     - Pointer lookup and bank reads issued (register-file store: table and bank reads issued together)
     - Run table read issued
   * - T
     - (none)
     - Read positions formed from the table words, ``keys.rd_*`` issued
   * - wait
     - (none)
     - Two cycles of ``KEYSLOT_RD_LAT``, then SECDED correction
   * - C1
     - Six (deep) or three (shallow) pair compares, each split into two 72-bit halves
     - Three pair compares
   * - C2
     - Halves combined, winner picked, pop and push decided
     - Same
   * - out
     - Push to the cell above and refill request to the cell below, both registered
     - Push, ``keys.pop`` and ``pop``, all registered

The read in stage R does not see the pops of the two items still in C1 and
C2 (five at the leaf). Stage C2 counts those pops on the same channel and
selects the pair that is one or two pops ahead (A1:B0, A0:B1, A2:B0, A1:B1 or
A0:B2), so back-to-back requests to one channel need no stall. If the head
that the count points at was not visible to the read, the item cannot be
served in this pass.

Requests between cells are covered by credits. A cell admits an item only
while it holds a credit for the request queue (8 entries) of the cell below.
It returns the credit itself when the item pushes nothing downward, and the
cell below returns it when it takes the request.

Deferral and retries
--------------------

A request whose pair has an input that is neither visible nor finished is
deferred. The channel's owed count goes up by one and ``evt.tree_defer``
pulses. A channel is eligible for a retry while its owed count is nonzero and
both inputs show a head or are finished. An input shows a head after a
decision when it still holds an entry once the decision's own pop is taken
off, when it is finished or exhausted, or when a push lands on it in the same
cycle. A channel enters a retry queue when:

* a push (or, at the leaf, an ``avail`` event) touches it while it is eligible,
* a deferral is recorded and both inputs show a head after it,
* a served retry leaves its owed count nonzero and both inputs still show a head after its pop.

A served retry whose pop empties an input therefore leaves the channel to the
wake of the push that refills it. This keeps the retry from coming back
before the refill and being deferred again. The wake of a push in the cycle of
a decision on the same channel takes the decision's view (owed count after
the decision, inputs after its pop), because the wake's table read cannot see
that decision.

A channel is queued only while its owed count exceeds the retries already on
their way through the cell pipeline for that channel. Each of those retries
serves one owed entry or is deferred and queues the channel again, so no
retry reaches stage C2 for a channel that owes nothing, except after a
finished push has cleared the count. The cell counts the retries in flight a
cycle ahead, for the channel entering C2 and for the channel of the next
wake. A retry admitted in the current cycle needs no count, because its
channel still reads as queued in that cycle. A channel that the fill sweep
has yet to visit, from the job start until the sweep passes it, counts as
having one retry on its way. Apart from the finished case, only a sweep item
can therefore find its owed count at zero, at most once per channel and job.

A queued flag per channel keeps each channel in the queues at most once, so
each queue holds one entry per channel (flops up to 64 channels,
``ibs_ram_1r1w`` above). The RAM form holds the next two channels in
registers ahead of the RAM, so a cell can take a retry from it in every cycle
while the following entry is read. It writes the RAM a cycle after the push
from registers of its own and counts the entry as stored only then. A retry
that finds its owed count at zero does nothing.

Leaf run tables
---------------

The leaf keeps the state of its runs in ``ibs_ram_1r1w`` words, one word per
channel holding both of its runs. Each run half of a word carries its own
even parity bit. The state is split by writer, so no word is changed by two
paths:

.. list-table::
   :header-rows: 1

   * - Table
     - Written by
     - Fields per run
   * - Arrival
     - ``avail``, two cycles after the event
     - Keys arrived (modulo 16), start position, seen, last, tile-end valid and slot of each half
   * - Pop
     - The pop in stage C2
     - Keys popped (modulo 16)
   * - Chunk
     - ``avail``, one cycle after the event
     - Chunk number of each half (one word per run half)

The visible count of a run is the arrived count less the popped count, and
its read position is the start position plus the popped count (modulo 8).
The start position is taken from the first ``avail`` of the run in a job, so
later chunks of a run must continue its position sequence, as staging
delivers them.

Each of the arrival and pop tables has one copy per read port, and every
write goes to all copies:

* the item port, read in stage R for the channel being admitted,
* the live port, read two cycles before C2 for the channel that reaches C2,
  which gives the visible and finished state of both runs to the decision,
* the arrival port, read in the cycle after ``avail`` from the arrival
  registers of the leaf, which the arrival adds to and writes back one cycle
  later, and which also forms the wake of the channel.

Each copy has its own write enable, address and data registers, which drive
its macro pins directly, and the RAM is written a cycle after the write port.
A read returns the old word when its address is written in the same cycle, so
a read misses the writes of its own cycle and of the cycle before. Registers
of the write port hold both. A pop reaches the write port one cycle after its
decision, as described in `Leaf live read and pop write`_. The arrival port
takes the newer of the two registered writes that matches its word, so it
sees every earlier arrival and every pop decided before the cycle of its read.
The item port takes both registered pop writes but only the older arrival
write, so it sees what a directly written RAM would show. The item port needs
no more, because pops not yet written are counted by the cell as pending pops
and an arrival not yet written only delays a key by one retry. The wake uses
a pop count that can be a few pops old. That can only make an input look
ready, which costs at most one retry and never loses a wake.

The leaf sweeps every table word to zero after reset and after
``job.flush``, one channel per cycle, and holds ``tree_idle`` low until the
sweep is done. The tree is idle again within ``2**(LEVELS - 1) + 2`` cycles after a
flush (2,050 in the product build). The chunk table is written before any
key of its half can be popped, so it needs no sweep.

A word that fails its parity check on any port ends the job with
``UNIT_TREE``, ``ERR_TREE_TABLE``, the run of the failed half and ``offset``
set to ``LEVELS``, and pulses ``evt.tree_table``. Parity is checked on the
stored word, not on a forwarded one. The last swept word is still being
written in the first cycle after the sweep, so reads issued then are not
checked.

Leaf live read and pop write
----------------------------

The pop decision of the leaf cell starts from registers of the leaf and drives
no table write directly. Otherwise the path from a pop table read through the
decision to the pop write registers fails the 2,222 ps period at ``LEVELS``
12.

The leaf follows the item channel through its own copy of the cell pipeline
registers, cleared with the cell, and issues the live read two cycles before
stage C2. In the cycle in which the word returns, the leaf adds every write to
that word up to the one on the write port in that cycle. It then registers
three flags for each run (a key shown, two keys shown, finished), once for
the word as it stands and once for the word after one more pop. In stage
C2 the only pop that this view can miss is the one decided in the cycle
before on the same channel, and that pop selects the second set. The cell
still sends ``q_next_chan``, which the leaf leaves unused, and the bound
checker asserts in every cycle that the channel of the live read equals it
(``a_leaf_live_chan``).

The pop of stage C2 is held for one cycle in registers, together with its run
and the live word it was decided on. The new count and parity are formed in
the next cycle on the write port, so the RAM is written two cycles after the
decision. The decision therefore drives only these registers, the chunk table
read and the pop reports. The item and arrival ports take the registered pop
writes as described in `Leaf run tables`_, so every port sees the same pops
as before, and the pipeline and the pending-pop count of the cell are
unchanged.

A parity failure on the live port is reported for the channel of the read, in
the cycle after the word returns. To flip a live read from a testbench, force
the read data three cycles after ``keys.rd_en`` of the item, as
``test-tree-table`` does.

The one-level synthesis of `Synthesis of one level`_ shows the effect at
``LEVELS`` 12::

   make synth SYN_TOP=ibs_tree_level_syn SYN_PARAMS="LEVELS 12 LEVEL 12" SYN_EXTRA=dv/unit/tree/ibs_tree_level_syn.sv JOBS=2

The figures are from OpenSTA at the slow corner before placement. The row
before the change is the run given in that section.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells, flip-flops, macros
     - Worst register path, slack
     - Failing register endpoints
     - Worst port path, slack
   * - Before
     - 174,556, 27,541, 288
     - -552.7 ps, leaf pop table read through the decision to the pop write register
     - 38
     - -898.8 ps, to ``ref_next_chan``
   * - After
     - 175,022, 27,609, 288
     - -264.6 ps, ``keys.avail_run`` to the flop copies of the woken and dequeue toggles in the cell
     - 7
     - -576.1 ps, to ``ref_next_chan``

After the change no failing endpoint was in the leaf source, whose worst
register path had 68.4 ps of slack (the decision to ``slot_pop_pos``). The
seven endpoints that still failed started at ``keys.avail_run``. They and the
port paths of that run are taken up in `Leaf arrival registers and read
copies`_.

Leaf arrival registers and read copies
--------------------------------------

The leaf takes every ``avail`` into registers of its own before it reaches a
table, so the staging register drives only these registers. They hold one
copy of the arrival for the leaf tables, one copy of its channel for each of
the five readers of the wake channel in the leaf cell, and a write enable,
address and data for the chunk table. The five readers are the wake flight
count with the wake match of the admission, and the wake ports of the
decision, wake, dequeue and skipped tables (``WAKE_COPIES``), so the wake
port of each cell table has a channel register of its own. The arrival is written to the leaf tables two cycles
after ``avail`` and wakes its channel in the leaf cell (``wake_valid``) two
cycles after ``avail``, one cycle later than without the registers. The chunk
table is written one cycle after ``avail``, long before a key of that chunk
can be popped.

The admission stage of the leaf cell keeps four copies of the item channel
(``READ_COPIES``), formed as for the stores with macro banks in `Store and
cell tables`_. They address the item port of the arrival table, the item
port of the pop table, the key slot read sent a cycle ahead
(``keys.rd_next_chan``), and the compare of the retries in flight for the
wake. Each copy equals the item channel whenever an item is admitted, which
is all that these readers need. The key slots use ``keys.rd_next_chan`` only
for a read that ``keys.rd_en`` confirms a cycle later. The item channel itself
still feeds the cell pipeline and the item registers of the leaf.

Without these registers and copies, ``keys.avail_run`` addressed every
wake-port reader and the arrival port of the leaf tables and wrote the chunk
table, and the item channel, loaded with the item ports of both leaf tables,
fed the wake flight count and ``keys.rd_next_chan``. The one-level synthesis
at ``LEVELS`` 12 gives the figures below. The row before is the same command
on the RTL without the change. Its toggle tables had moved from flops onto
macros since the run in `Leaf live read and pop write`_, which changed its
paths, and its wrapper still loaded the refill outputs of the leaf. The
wrapper now leaves ``ref_valid``, ``ref_chan``, ``ref_next_chan`` and
``q_chan`` of the leaf open and holds ``ref_take`` low, as ``ibs_tree``
does, so no path ends at them.

.. list-table::
   :header-rows: 1

   * - RTL
     - Cells, flip-flops, macros
     - Worst register path, slack
     - Failing register endpoints
     - Worst port path, slack
   * - Before
     - 28,800, 3,043, 384
     - -762.3 ps, request queue read pointer through the admission and the item channel (1,080.6 ps gate) to ``wake_flight``
     - 570
     - -1,025.4 ps, the same start to ``key_rd_next_chan``
   * - After
     - 30,083, 3,180, 384
     - 65.1 ps, pending-pop match of stage C2 through the winner select (1,051.6 ps gate) to ``leaf_pop_pos``
     - 0
     - 689.6 ps, awake toggle read to ``key_rd_next_chan``

The worst path after the change is the one that the pop write registers left
in the leaf source, and the winner select still drives the chunk table read
address (321.5 ps of slack), so both must be watched at placement.

The extra cycle of the wake left the rates of the tree unchanged:
``test-tree-rate`` measures 1.0000 entries per cycle and
``test-tree-local-rate`` 0.9899, and the deep-channel figures are given in
`Rate of one deep channel`_. ``test-top-perf-64b`` measures 0.9942 entries
per cycle in its steady-state window against 0.99, where the RTL before the
change was recorded at 0.9943.

Store and cell tables
---------------------

A register-file table is an ``ibs_tree_table``. It keeps one
``ibs_ram_1r1w`` copy per read port, and its single write port writes every
copy. Each word carries an even parity bit over its fields. A read is issued
one cycle before its data are used. On the live, push and wake ports a read
that is issued in the cycle of a write to the same word takes the written
word from a register of the write port, so it sees every earlier write. A
field that two paths change is split into words that each path owns, and
the value is formed after the read.

The channel tables of a cell set ``REG_WRITE``. Each copy then has its own
write enable, address and data registers, kept apart in synthesis, which
drive its macro pins directly, and the RAM is written a cycle after the
write port. A read therefore takes the newer of two registered writes, the
one of its own cycle and the one of the cycle before, and a reader sees the
same values as without the registers. The last swept word is still being
written in the first cycle after the sweep, so parity is not checked on
reads issued in that cycle. The stores keep direct writes, because their
item port reads the banks and the tables without a bypass.

A register-file store must have depth 2 with two entries read ahead, which
gives one slot per bank word. The bank address is then the channel alone, so
the banks are read in stage R beside the tables, and the head rotation and
the counts are formed in C1 from the table words. The item read takes no
bypass, so it sees the same pushes as the banks, and the pops still in
flight are counted by the cell as with flop tables. A register-file store
therefore adds no cycle to the cell pipeline.

Every store with macro banks (32 inputs and more, cells 5 to 11 in the product
build) reads each bank from channel registers of its own. The admission stage
keeps one copy per bank, and one for the tables, of every register that it
picks the item channel from: the sweep position, the head of the request
queue and the heads of the two retry queues. The copy of the request queue
head is loaded a cycle ahead, from the queue or, when the queue will be empty,
from the refill channel that the cell above sends a cycle ahead
(``ref_next_chan``). Each copy of the read channel is an AND-OR of its own
registers with four selects. The selects leave out the run and credit gates,
which only decide whether the item goes, so a copy can differ from the item
channel in a cycle without an item. A flop-table store looks up its counts
and head rotation with the table copy, and each bank of a depth-8 store looks
up the read pointer for its own word with its own copy.

A register-file store splits each bank by width into ``ceil(ENT_W / 64)``
parts (three parts of 56 bits in the product build), one per column of 64-bit
macros, and every part has its own copy. A copy then drives the address pins
of 8 macros at cell 11 instead of 24. The cell below keeps one copy of its
push channel register per bank, which gives the write address of every part
of that bank.

Two terms of the admission are formed a cycle ahead and registered, to keep a
compare and a table mux off the read address. The match between the channel
of the next wake and the next request queue head is compared from the
channels that the cells above and below send a cycle ahead, and the wake
valid of the admission cycle gates it. A cell with flop tables reads the
tile-end mark of the next request a cycle ahead, with the writes of that
cycle. None of the copies and early terms adds a cycle to the pipeline.

.. list-table::
   :header-rows: 1

   * - Table
     - Written by
     - Fields per channel
   * - Store pop
     - The pop in stage C2
     - Read pointer of each input (modulo twice the depth)
   * - Store push
     - The push from the cell below
     - Write pointer and finished flag of each input
   * - Cell decision
     - Stage C2 of every item
     - Decision part of the owed count less its job-start value, exhausted flags of both inputs, requeue toggle, tile-end toggle
   * - Cell wake
     - A wake that queues the channel
     - Wake toggle
   * - Cell dequeue
     - A retry taken from a queue
     - Dequeue toggle
   * - Cell awake
     - Every wake of the channel
     - Awake toggle
   * - Cell skipped
     - A request recorded at admission, one cycle later
     - Count of skipped requests (modulo 16)

A FIFO count is the write pointer less the read pointer. A channel is queued
while the parity of its three toggles is odd, and it is past its tile end
while its tile-end and awake toggles differ. The owed count is the decision
part plus the skipped count, and the decision writes its part as the new owed
count less the skipped count it read, so a skip in the same cycle is not lost.
The skipped count is written a cycle after the admission, from a read issued
in the admission cycle, and the decision and wake views add a skip that is
being written in their own cycle. The enqueue that queues a
channel stores, along with the channel in the retry queue, the dequeue toggle
that makes the channel unqueued again, so the dequeue writes it without a
read. The owed count is stored relative to the depth it starts each job
with, so a swept word means a full owed count.

The read ports are:

.. list-table::
   :header-rows: 1

   * - Port
     - Store
     - Cell
   * - Item
     - Stage R, for the channel admitted, without bypass
     - (none)
   * - Live
     - Stage C1, for the channel entering C2
     - Stage C1, for the channel entering C2
   * - Push and wake
     - The cycle before the push, for the channel in stage C2 of the cell below
     - The cycle before the wake, for the same channel (the arrival at the leaf)
   * - Admission
     - (none)
     - The cycle before a request arrives, for the channel in stage C2 of the cell above (tile-end and awake toggles), and the admission cycle of a skipped request (skipped count)

Each table keeps one ``ibs_ram_1r1w`` copy per port that reads it, with the
parity bit checked on every copy. The admission port needs the channel of
the next request a cycle ahead, which the cell above and the stall predictor
both send.

Every table sweeps its words to zero after reset and after ``job.flush``
and holds ``tree_idle`` low until the sweep is done, like the leaf tables.
Pushes and wakes that arrive during the sweep are dropped. A word that fails
its check ends the job with ``UNIT_TREE``, ``ERR_TREE_TABLE``, the channel as
``run`` and the cell's level as ``offset``, and pulses ``evt.tree_table``.

Finished entries and tile ends
------------------------------

Runs at or beyond ``num_runs`` are finished from the start. A run is also
finished once ``avail_last`` has been seen and every visible key is popped. A
cell whose two inputs are both finished pushes a finished entry, which sets
the finished flag of that FIFO and takes no slot. The channel's owed count is
cleared at the same time, and every later request for it pushes the finished
entry again, which changes nothing. The root presents a
finished entry on ``out`` once, for the first request after both root inputs
are finished, and then stops admitting work.

In run formation a popped entry with ``eot`` set marks its input exhausted,
and an exhausted input compares as finished. When the other input is already
exhausted or finished, both marks are cleared and the pushed entry carries
``eot``. The channel is then marked past its tile end until the next push into
either of its inputs (an ``avail`` at the leaf) wakes it. The next tile of a
half is placed only after the tile end of the previous one has left the root,
so both inputs stay empty while the mark is set. A request for a marked
channel is therefore owed at once: admission adds one to the owed count and
spends no compare slot on it. The retry that fills the channel for the next
tile then takes a slot as usual. Each tile end of cell k skips as many
requests as the FIFO above holds (2,048 at the leaf of the product build), so
every cell spends one slot per entry, and with requests ahead of retries the
fill of the other half uses the slots of the skipped requests.

Every cell therefore has exactly as many slots in a tile as the tile has
entries, and the fill of the other half must fit into the time between the
last entry of the current tile passing the cell and the switch of halves at
the root. Below the boundary that is about 1,000 cycles (cell 8) to 4,900
cycles (the leaf), and in cell k above it about ``8 x 2**(k-1)`` cycles. Any
slot that a cell loses in that time, to a deferral, a stale retry or an empty
retry queue, delays the switch. ``test-tree-local-rate`` measures 0.9993
entries per cycle within each tile and 0.9899 over tiles 1 to 6 against
0.99, which is about 79 cycles lost at each switch of halves. No stale
retry takes a slot in that job. The deep cells finish the fill of the other
half only just before the switch (cell 3 one to three cycles before it), and
cell 2 still serves about five fill retries of the new half after it. Each
deep cell also spends about two slots per tile end on requests that arrive
before the tile-end mark of their channel is written. ``dv/known_issues.txt``
records the miss.

The mark of an arriving request is read a cycle ahead from the channel that
the cell above pops in stage C2, and it is kept with the request while it
waits in the request queue. A wake of the channel clears the kept mark, and a
request whose channel is woken in its admission cycle goes through the
pipeline. A request that arrives before the mark is written (within a few
cycles of the tile end) also goes through the pipeline and is deferred there.
The marks are not used at the root or in merge jobs. With ``OP_RUNFORM`` the root does not compare. It outputs from the
current half until it pops an ``eot`` entry and then switches halves. If the
current half is finished, it takes the other one. A deferred root request then
waits only for the half that the root drains, so a tile is merged while the
other half is still being formed.

Fill, stop and flush
--------------------

On ``job.start`` every owed count is set to the depth of the FIFO it feeds
(the root's owed count starts at 0), and the fill sweep runs bottom up: the
leaf sweeps its channels first, and each cell starts when the cell below has
finished. Channels with two finished inputs push their finished entries, and
the others fill themselves through retries as chunks arrive.

With ``job.stop`` high no cell admits new work. Items already in a pipeline
finish, including their ``keys.pop`` reports. ``tree_idle`` rises once every
pipeline is empty. ``job.flush`` clears every flop table, queue and credit in
one cycle and starts the sweeps of the leaf and register-file tables, and
``tree_idle`` rises when the longest sweep (``2**(LEVELS - 1)`` words) ends.
The same sweeps run after a reset. Because the owed counts of a register-file
cell table come out of the sweep at their job-start value, a job must be
preceded by a flush or a reset, which the job engine always issues.

Stall predictor
---------------

Requests from cell ``DEEP_LEVELS`` to cell ``DEEP_LEVELS + 1`` pass through
``ibs_stall_predictor``. It keeps the channel of its release in each of the
last ``WINDOW`` cycles, and it releases a request only while fewer than two
releases to the same channel are in the window, which is what a depth-2 FIFO
covers. Waiting requests sit in a 16-entry queue, and cell ``DEEP_LEVELS``
holds one credit per queue entry. In every cycle the oldest
request whose channel is clear is released, and the new request from cell
``DEEP_LEVELS`` competes as the youngest entry. Requests to different channels
are independent, so a blocked channel does not hold back the others. A cycle
in which requests wait, the cell below has a credit and none can be released
counts in ``evt.pred_hold``.

A released request reaches cell ``DEEP_LEVELS + 1`` from a register of the
predictor one cycle after its release, and the predictor sends its channel a
cycle ahead (``out_next_chan``) like any cell above. The register keeps the
window compare and the pick out of the admission and store reads of the cell
below. Every release is delayed alike, so the window still spans the same
refill round trip.

The window is 9 cycles when a shallow cell feeds another shallow cell and 5
cycles when only the leaf is below. The refill of a shallow FIFO fed by the
leaf becomes readable 10 cycles after the request reached the cell that owns
the FIFO (3 cycles to the leaf, 6 in the leaf, 1 to count the push). Below the
boundary every request is admitted as it arrives, so two requests keep their
spacing on the way down and can reach the same leaf channel, which makes the
10 cycles binding at the boundary. A shallow FIFO fed by a shallow cell needs
only 7. These figures are the same with register-file stores and with the
tile-end marks, because the mark of a request is read while the request is
still in the cell above and admission takes no extra cycle. With only the
leaf below, the window covers the five leaf pops that a leaf read cannot see.

Rate of one deep channel
------------------------

When every entry of a job comes through channel 0 of deep cell k, every
request at the boundary names one of the ``2**(DEEP_LEVELS + 1 - k)`` channels
of cell ``DEEP_LEVELS + 1`` below it. The predictor releases at most two
requests per channel in any ``WINDOW + 1`` cycles, so the root rate cannot
exceed ``2 * 2**(DEEP_LEVELS + 1 - k) / (WINDOW + 1)`` entries per cycle.
That is the bound r(k) in the tree timing section of ``doc/interface.rst``.
A run of requests to one channel of cell 6 or 7 therefore cannot reach 0.99
entries per cycle for every key pattern. The predictor cannot know at release
time which leaf channel a request will reach, so it must allow for two
requests to one boundary channel following the same path to the leaf.

The bound r(k) is a ceiling that the predictor sets. It also assumes that
every boundary channel always has a request waiting. With random keys the
share of each boundary channel drifts, and a channel that has to supply more
than two releases per window for a while drains the depth-8 FIFOs above it
while the other channels have releases to spare. The predictor therefore
needs enough waiting requests to find one for a clear channel, which is why
it has a 16-entry queue and cell ``DEEP_LEVELS`` holds 16 credits. With 8 of
each, cell 5 reached only 0.949 entries per cycle in the same jobs.

The rate that depth 8 allows under the predictor's rule comes from a cycle
model of the same jobs (``dv/unit/tree/deep_rate_bound.py``). The model keeps
the cells from k to the boundary, their depth-8 FIFOs and the predictor's
release rule. It draws the winner of every pop at random and serves every
request as soon as its winner has arrived, with no limit from credits,
queues or compare slots. It takes the latencies of the RTL. An entry released
at the boundary becomes readable in cell ``DEEP_LEVELS`` 9 cycles later, 8
cycles through the cells below plus the release register of the predictor,
and a refill between deep cells takes 6 cycles. Each figure is the mean over
three seeds of 60,000 cycles, measured after the first fifth.

``test-tree-deep-rate`` checks cell k against the model's depth-8 figure
less 0.01. Its make target runs the model first, which writes the figure of
every deep cell to ``build/tree-tb/deep_rate_model.txt``, and the testbench
reads that file (``+deep_model``) and fails if the file or a cell's figure is
missing. The table gives the figures of ``make test-tree-deep-rate``. A pass shows that the RTL loses nothing to its own scheduling
beyond what depth 8 and the predictor impose. ``test-tree-deep`` runs the
same jobs and checks only their output. Before the predictor sent its release
from a register, the same target measured 0.9956, 0.7177 and 0.3709 for cells
5 to 7, and the cycle of the register costs up to 0.0022 of that.

.. list-table::
   :header-rows: 1

   * - Cell k
     - r(k)
     - Model, depth 8
     - Target
     - RTL
   * - 1
     - 1
     - 0.9984
     - 0.9884
     - 1.0000
   * - 2
     - 1
     - 1.0000
     - 0.9900
     - 1.0000
   * - 3
     - 1
     - 0.9996
     - 0.9896
     - 0.9999
   * - 4
     - 1
     - 0.9998
     - 0.9898
     - 0.9999
   * - 5
     - 1
     - 0.9992
     - 0.9892
     - 0.9951
   * - 6
     - 0.8
     - 0.7123
     - 0.7023
     - 0.7155
   * - 7
     - 0.4
     - 0.3752
     - 0.3652
     - 0.3702

``make tree-deep-bound`` prints the model for cells 6 and 7 at other depths
and latencies (three seeds, lowest to highest):

.. list-table::
   :header-rows: 1

   * - Case
     - Cell 6
     - Cell 7
   * - Depth 8, latencies of the RTL
     - 0.7089 to 0.7149
     - 0.3738 to 0.3766
   * - Depth 8, every latency one cycle
     - 0.7271 to 0.7382
     - 0.3773 to 0.3802
   * - Depth 16, latencies of the RTL
     - 0.7588 to 0.7641
     - 0.3849 to 0.3872
   * - Depth 24, latencies of the RTL
     - 0.7689 to 0.7756
     - 0.3909 to 0.3933

Even with one-cycle latencies depth 8 stays below r(k) less 0.01 in cells 6
and 7, and cell 7 reaches it only at depth 24.

Faults and events
-----------------

.. list-table::
   :header-rows: 1

   * - Fault
     - Report
     - Event
   * - Single-bit key slot error in a popped key
     - Corrected
     - ``ecc_key_corr``
   * - Double-bit key slot error in a popped key
     - ``UNIT_TREE``, ``ERR_KEY_ECC``
     - ``ecc_key_uncorr``
   * - Parity error in a popped tree entry
     - ``UNIT_TREE``, ``ERR_TREE_PARITY``
     - ``tree_parity``
   * - Parity error in a leaf table word
     - ``UNIT_TREE``, ``ERR_TREE_TABLE``, run, ``offset`` = ``LEVELS``
     - ``tree_table``
   * - Parity error in a store or cell table word of cell k
     - ``UNIT_TREE``, ``ERR_TREE_TABLE``, channel, ``offset`` = k
     - ``tree_table``

A key ECC report names the run and, as ``offset``, the entry offset
``4 x chunk + slot``. The leaf keeps ``keys.avail_chunk`` for both halves of
every run in an ``ibs_ram_1r1w`` (one word per run half, with even parity),
writes it when the chunk arrives and reads it when a key of that half is
popped. The same offset goes out on ``pop.offset`` with every pop report. A
parity report names the run of the entry and holds its key slot position
(the tag, 0 to 7) as ``offset``, because cells above the leaf do not track
positions within a run. Only popped entries are checked, so each fault
is reported once. If two cells fault in the same cycle, only one report is
kept. Each event bit is the OR over all cells, so two deferrals in one cycle
count once.

Timing figures
--------------

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Items admitted per cycle by each cell, for any sequence of channels
     - 1
   * - Request in stage R to push in the cell above, internal cell
     - 3 cycles
   * - Request in stage R to push in the cell above, leaf
     - 6 cycles
   * - Refill round trip in cells 1 to ``DEEP_LEVELS``: an entry pushed for a request that cell k+1 admits in cycle t is readable by cell k in cycle t + 4
     - 4 cycles
   * - Same for a cell whose child is the leaf (cell 7 in the layout build)
     - 7 cycles
   * - Root output latency: an ``out.req`` in cycle t, with both root heads present and no retry pending at the root, gives ``out.valid`` in cycle t + 3
     - 3 cycles
   * - Arrival to wake: a ``keys.avail_valid`` in cycle t wakes its channel in the leaf cell (``wake_valid``) in cycle t + 2
     - 2 cycles

Note that depth 8 with three entries read ahead covers a round trip of at
most six cycles. The product build meets it in every deep cell. In the layout
build the leaf sits directly below cell 7, whose round trip is seven
cycles, so that cell can fall short of one entry per cycle on an unbroken run
of requests to one channel. No test measures this in the layout build.

Synthesis of one cell
---------------------

Every table write enable inside a cell of levels 10 to 12 comes from a
register of its own: one per copy of each register-file channel table, and
one for the RAM of each retry queue. The write address and data have their
own registers beside it. A single cell is synthesized at full size with the
parameters that ``ibs_tree`` gives it, for example at level 10::

   make synth SYN_TOP=ibs_tree_cell SYN_PARAMS="LEVELS 12 LEVEL 10 KEY_W 132 LOOK 2 SRC_LAT 1 OWED_INIT 2 OWED_W 4 REQ_DEPTH 8 CREDITS 8 TABLE_MAX 256" JOBS=2

Level 12 is the leaf cell and takes ``SRC_LAT 4``. The figures are from
OpenSTA at the slow corner before placement, with the 2,222 ps period.

.. list-table::
   :header-rows: 1

   * - Level
     - Cells
     - Flip-flops
     - Macros
     - Worst register path, slack
     - Worst port path, slack
   * - 10
     - 90,774
     - 15,366
     - 20
     - 1,538.8 ps, ``pipe[0]`` to the read register of a skipped-count copy
     - 258.8 ps, ``req_chan`` to ``rd_chan``
   * - 11
     - 84,336
     - 13,882
     - 64
     - 1,297.1 ps, skipped-count macro read to ``push_ent``
     - 250.2 ps, ``req_chan`` to ``rd_chan``
   * - 12
     - 159,259
     - 26,307
     - 128
     - 1,139.0 ps, ``pipe[3]`` to the read register of an awake-toggle copy
     - 2.0 ps, ``req_chan`` to ``rd_chan``

Levels 10 and 11 were synthesized before the pending sweep visit was added to
the retry count, which adds two compares of a channel against the sweep
position. No endpoint fails in any of the three runs. A macro write-enable
pin is reached from the registers of its own table copy or queue through at
most the row decode of the macro tiling, which is three gates and 87.6 ps at
level 12. The port paths include the input and output delays of
``syn/ibs.sdc``, so they stand for paths that cross into the cells above and
below. The level-12 port path from ``req_chan`` to ``rd_chan`` has a
546.7 ps gate on a heavily loaded net and only 2.0 ps to spare, so it must be
watched at placement.

Synthesis of one level
----------------------

In the whole block the inputs of a cell come from registers of the cells
around it, and a single register or admission gate drove the read address or
write data of every bank copy of a store, through an unbuffered net. The
single-cell runs above take those inputs from ports with the input delay of
the SDC, so they do not show these paths. ``dv/unit/tree/ibs_tree_level_syn.sv``
holds one cell with its store, or with the leaf source at the leaf, set up as
``ibs_tree`` sets up level ``LEVEL``, and launches every input from a register
of its own. The refill channel sent a cycle ahead is a register there, where
the whole tree forms it in the decision stage of the cell above. At level
``DEEP_LEVELS + 1`` the wrapper also holds the stall predictor, whose input
comes from registers, so the path from the predictor into the cell is timed
as in the whole block. For example, at level 11::

   make synth SYN_TOP=ibs_tree_level_syn SYN_PARAMS="LEVELS 12 LEVEL 11" SYN_EXTRA=dv/unit/tree/ibs_tree_level_syn.sv JOBS=2

The table gives the figures of that command for levels 10 to 12 before the
read and push channel copies and the leaf table write registers described
above, and for levels 11 and 12 after them. Slack is from OpenSTA at the slow corner before
placement, and the failing endpoints are register paths.

.. list-table::
   :header-rows: 1

   * - Level
     - RTL
     - Cells, flip-flops, macros
     - Worst register path, slack
     - Failing endpoints
   * - 10
     - before
     - 203,129, 34,148, 68
     - -494.4 ps, admission item channel to the item read of a store table (flops)
     - 29
   * - 11
     - before
     - 96,385, 14,230, 208
     - -4,356.1 ps, admission item channel (3,628.1 ps gate) through the bank read addresses to ``wake_flight``
     - 801
   * - 12
     - before
     - 173,931, 27,398, 288
     - -3,119.5 ps, leaf pop table read to the pop write data of all three copies
     - 1,006
   * - 11
     - after
     - 97,133, 14,287, 208
     - -305.7 ps, push channel of the cell below through the admission selects to the read address of one bank (789.6 ps gate into 24 macro pins)
     - 656
   * - 12
     - after
     - 174,556, 27,541, 288
     - -552.7 ps, leaf pop table read through the decision (1,078.5 ps gate in the cell) to the pop write register
     - 38

At level 11 the read address of the banks failed by 4,356.1 ps, because the
admission output drove the 96 macros of the four banks and the 16 macros of
the table item ports. With the copies every remaining failing endpoint is a
read address pin of the store: 576 bank pins, which a copy reaches through
one AND-OR gate into the 24 macros of its bank tile (789.6 ps before
buffering), and 80 table pins at -50.3 ps.

At level 12 the write ports of the leaf tables failed by 3,119.5 ps, because
the pop decision drove the write data of the 48 macros of the three pop table
copies. With the write registers of each copy the 38 remaining endpoints are
reached from the decision of the cell, whose slowest gate (1,078.5 ps) drives
the winner select, and from ``keys.avail_run``, which addresses the
2,048-word flop copies of the woken and dequeue toggles (-264.6 ps). `Leaf
arrival registers and read copies`_ gives the runs that followed.

The next table gives the same command at levels 5, 8 and 11 before and after
the read copies of the flop-table stores, the bank parts of the register-file
stores, the early wake match and tile-end mark, and the registered predictor
release. The level-8 row before them comes from the earlier RTL with the
predictor added to the wrapper. No endpoint fails after the changes.

.. list-table::
   :header-rows: 1

   * - Level
     - RTL
     - Cells, flip-flops, macros
     - Worst register path, slack
     - Failing endpoints
   * - 5
     - before
     - 20,347, 2,089, 32
     - -772.4 ps, push channel of the cell below through the wake match and the admission selects to the read address of every bank (1,058.0 ps gate)
     - 42
   * - 8
     - before
     - 43,381, 5,701, 12
     - -374.6 ps, predictor queue through the pick, the admission and the count lookup (51 cells) to ``snap_cnt`` of the store
     - 14
   * - 11
     - before
     - 97,133, 14,287, 208
     - -305.7 ps, as in the table above
     - 656
   * - 5
     - after
     - 21,398, 2,160, 32
     - 191.0 ps, request queue read pointer through the admission to the credit count
     - 0
   * - 8
     - after
     - 43,059, 5,710, 12
     - 629.8 ps, stage C2 channel through the pop to a read pointer of the store
     - 0
   * - 11
     - after
     - 98,254, 14,392, 208
     - 57.9 ps, push channel of the cell below to the write address register of the store push table (988.7 ps gate)
     - 0

At level 5 the read enable of the banks (``rd_valid``) is now the slowest
control into the macros, at 663.9 ps of slack with a 1,076.6 ps gate on its
32 pins. At level 8 the predictor's own paths keep 1,024.5 ps.

The toggle tables of the cells have since moved from flops onto macros. On
the current RTL, with the leaf arrival registers and item channel copies, the
same command gives:

.. list-table::
   :header-rows: 1

   * - Level
     - Cells, flip-flops, macros
     - Worst register path, slack
     - Failing endpoints
   * - 11
     - 25,275, 2,110, 256
     - 41.3 ps, store pop table read through the pop to the write data of a pop table macro (1,152.1 ps gate)
     - 0
   * - 12
     - 30,083, 3,180, 384
     - 65.1 ps, as in `Leaf arrival registers and read copies`_
     - 0

At level 11 the store's pop table is still written from the decision without
a register, which leaves the smallest margin of the two levels.

Verification
------------

The bound checker ``dv/checkers/ibs_tree_chk.sv`` binds into ``ibs_tree`` and
reaches every level by hierarchical name. It asserts:

* ``out.valid`` only for granted requests, the finished entry once and last,
* sorted output on (key, run) in merge mode and every run in tag order,
* no FIFO overflow, no pop of an empty FIFO or an empty leaf run, no real entry after a finished one,
* every leaf pop at the read position of its run, against a flop model of the leaf tables kept in the checker,
* owed counts never above the depth of the FIFO above, admission only with a credit,
* no channel left eligible without a retry (wake, deferral recheck and requeue), where a channel is eligible while it owes more than the retries in flight for it,
* a retry taken only for a channel marked queued, and a channel requeued only when both of its inputs (at the root in run formation, the input it drains) hold a head after the decision's pop, are finished or exhausted, or take a push in that cycle,
* no retry other than a sweep item in stage C2 of a cell below the root for a channel that owes nothing, unless both of its inputs are finished,
* the serve and refill timing above,
* no request deferral in a shallow cell while the tree is settled,
* every store and cell table value used in stage C2, in a wake and at
  admission equal to the checker's own model, which it builds from pushes,
  pops, deferrals, skipped requests and queue events rather than from the
  values the design writes,
* a request skipped at admission only for a channel past its tile end and not
  woken in that cycle, and no entry stored behind a tile end in a FIFO,
* the root output latency above,
* ``out.bad`` on exactly the outputs from the first popped entry with bad
  parity or a failed key slot on, with the parity of every entry popped above
  the leaf recomputed by the checker and the key check taken from the cell.

In the tree testbench ``dv/unit/tree/tb_tree_copy_chk.sv`` also checks that
every copy of the item channel in the admission stage names the item channel
while an item is admitted, and that every copy of the push channel of a cell
names the push channel while a push is valid.

The tree is settled when every leaf run holds two keys or is finished,
nothing is owed, queued or swept in the cells at and below
``DEEP_LEVELS + 1`` and their request queues are empty, and this has held for
``3 x (LEVELS - DEEP_LEVELS) + 7`` cycles, which covers a request already
below the boundary.

The random tests (``test-tree-basic``, ``test-tree-l8``, ``test-tree-l12``)
also count two leaf table hazards and fail if either never occurs: a pop and
an arrival on one run in the same cycle, and an item read 1, 2 and 3 cycles
after a write to its word. At ``LEVELS`` 12 they also count, for the store
and cell of level 11, a pop and a push on one store channel in the same cycle
and store and decision reads 0 to 3 cycles after a write to their word, and
fail if any count is zero. The abort tests (at ``LEVELS`` 3, 8 and 12) stop a
job in mid-fill, flush it and start the next job as soon as ``tree_idle``
rises, while the tables still hold the stopped job's state until the sweep
clears them.

Entry fault injection
---------------------

You can raise ``TREE_PARITY`` from a testbench by flipping any bit of an
entry held in a store bank, a payload tag bit included. The banks of the store of cell k are

.. code-block:: text

   u_tree.g_level[k].g_store.u_store.g_side[s].g_bank[b].u_ram

below ``ibs_top``, where ``s`` is the input side (0 for input 2c, 1 for
input 2c+1) and ``b`` is the slot modulo the bank count (4 in cells 1 to
``DEEP_LEVELS``, 2 below). A stored word is
``{parity, key, run, tag, pos, fin, eot}`` with the parity in bit
``KEY_W + LEVELS + 23`` (167 in the product), the run in bits 23 to
``22 + LEVELS``, the payload tag in bits 5 to 22 and the key slot position in
bits 2 to 4. The parity is even over all other bits. Flip a bit of
``g_model.mem[addr]`` in the cycle after the bank's ``we`` is high, where
``addr`` is the bank's ``waddr`` of that cycle. The entry is then checked
when cell k pops it, which every complete job does once, and the job ends
with ``UNIT_TREE``, ``ERR_TREE_PARITY``, ``run`` set to the run field of the
word and ``offset`` set to its position field. For a tag bit, flip bit
``5 + i`` of the word for tag bit ``i`` (bit 12 for tag bit 7, as
``test-tree-table`` does in cell 3). The slot is not written again before the
entry is popped. Note that the cell pushes the entry on with parity formed
over the flipped word, so a top-level test must expect the job to end
with the parity record, not with a payload fault for the wrong line. The
tree sets ``bad`` on its output for that entry and every later one, so the
output assembler reads no payload for them and returns no line. Note
that forcing the bank's ``rdata`` for one cycle instead raises the fault only
if the cell serves that entry in the same pass, which depends on the keys.

In a register-file store (cells 9 to 11 of the product build) ``u_ram`` holds
only bits 0 to 55 of the word. Bit ``i`` of 56 and above is held in
``g_bank[b].g_part[p].u_ram`` with ``p = i / 56``, as bit ``i - 56 x p`` of
that part.

Table fault injection
---------------------

You can flip a bit of a leaf table read from a testbench by forcing the read
data of one wrapper copy for one cycle. From the top of the block
(``ibs_top``) the wrappers are

.. list-table::
   :header-rows: 1

   * - Table read
     - Path below ``ibs_top``
   * - Arrival, item port
     - ``u_tree.g_level[LEVELS].g_leaf.u_src.u_table.g_copy[0].u_arrive.rdata``
   * - Pop, item port
     - ``u_tree.g_level[LEVELS].g_leaf.u_src.u_table.g_copy[0].u_pop.rdata``
   * - Arrival and pop, live port
     - same with ``g_copy[1]``
   * - Arrival and pop, arrival port
     - same with ``g_copy[2]``
   * - Chunk
     - ``u_tree.g_level[LEVELS].g_leaf.u_src.u_chunk.rdata``

Bit 0 of an arrival or pop word belongs to the even run of the channel, and
the upper half of the word to the odd run. Force the value in a cycle in which
the port's read is used (``keys.rd_en`` for the item port, every cycle for the
live port, two cycles after ``keys.avail_valid`` for the arrival port, the
cycle of ``pop.valid`` for the chunk table) and release it at the next clock
edge. The wrapper path is the same in the layout build, because the port
belongs to ``ibs_ram_1r1w`` whether or not a macro sits behind it.
``test-tree-table`` flips five of these reads, one per job, and expects the job to end
with ``TREE_TABLE`` for the run whose half was flipped.

The store and cell tables held in register files are reached the same way.
Every ``ibs_tree_table`` holds one ``ibs_ram_1r1w`` per read port under
``g_copy[p].u_ram``, where ``p`` is 0 for the item port (0 for the decision
port of a cell), 1 for the live port (1 for the wake port of a cell) and 2
for the push port of a store (2 for the admission port of a cell). The
awake table of a cell has the decision and admission ports as copies 0 and
1, and the skipped table has the decision, wake and admission ports as
copies 0 to 2. The top bit of a word is its parity bit. One
path per table in the product build is:

.. list-table::
   :header-rows: 1

   * - Table
     - Path below ``ibs_top``
     - Read used
   * - Store pop, cell 11
     - ``u_tree.g_level[11].g_store.u_store.g_ram.u_pop.g_copy[0].u_ram.rdata``
     - The cycle after ``rd_valid`` of cell 11
   * - Store push, cell 11
     - ``u_tree.g_level[11].g_store.u_store.g_ram.u_push.g_copy[1].u_ram.rdata``
     - Every cycle of a job
   * - Cell decision, cell 12
     - ``u_tree.g_level[12].u_cell.u_table.g_ram.u_cell.g_copy[0].u_ram.rdata``
     - Every cycle of a job
   * - Cell wake, cell 12
     - ``u_tree.g_level[12].u_cell.u_table.g_ram.u_woken.g_copy[1].u_ram.rdata``
     - The cycle of ``wake_valid`` of cell 12
   * - Cell dequeue, cell 11
     - ``u_tree.g_level[11].u_cell.u_table.g_ram.u_taken.g_copy[0].u_ram.rdata``
     - Every cycle of a job

A flip in a port read every cycle is reported for the channel in stage C2 of
that cell (``c2.chan``) in the cycle of the flip, a flip in the wake port
for ``wake_chan``, and a flip in the admission port for the arriving
request's channel. At ``LEVELS`` 12 ``test-tree-table`` flips one data bit
of each of these five reads in a job of its own, in a cycle whose channel is
not 0, and expects ``TREE_TABLE`` with that channel and level. The checker
stops comparing its table model from the cycle in which a table word fails
its parity until the next flush, because the job then ends and its state is
no longer used.

``make formal-tree`` runs six SymbiYosys proofs and one cover run on
``LEVELS`` = 3, ``DEEP_LEVELS`` = 1 and ``KEY_W`` = 4 through the wrapper
``dv/formal/tree/ibs_tree_formal.sv``. The environment starts one merge job of
up to four runs with one chunk of up to four keys each, delivered in any order
and at any time. The job starts in step 5, once the leaf has swept its four
table words after reset. Every proof is bounded model checking.

.. list-table::
   :header-rows: 1

   * - Proof
     - Property
     - Depth
   * - ``sorted``
     - Output sorted on (key, run), every run in its own order
     - 31
   * - ``conserve``
     - Every entry once with its own key, only granted entries, the finished entry after all of them
     - 31
   * - ``fifo``
     - No FIFO overflow or empty pop
     - 29
   * - ``shallow``
     - No request deferred in a shallow cell once the tree is settled (``a_shallow``), not reached at this depth
     - 48
   * - ``shallow_full``
     - ``a_shallow`` in a job of four runs of four keys, sent in steps 6 to 9
     - 62
   * - ``settled``
     - Cover of the settled tree (``c_settled``) and of a request decided in the shallow cell after it (``c_shallow_req``), in the job of ``shallow_full``
     - 62
   * - ``latency``
     - Root output latency of 3 cycles
     - 35

The ``sorted``, ``conserve`` and ``latency`` depths are those of the earlier
flop-table build plus five steps, four for the later start and one for the
longer leaf pipeline, so they cover the same part of a job: the fill and the
first outputs. The ``fifo`` proof runs to depth 29.

The ``shallow`` and ``shallow_full`` proofs check the rule of the stall
predictor, that a shallow cell never serves from an empty FIFO. A request from
the cell above must not be deferred in a shallow cell while the tree is
settled, with settled defined as for the bound checker above (13 steps at this
size, counted in ``f_settled_for``). A retry may still find an input empty.
The assertion can fail only in a step in which cell 2 decides a request in a
settled tree, which ``c_shallow_req`` covers. That step comes late, because
cell 2 must first push the 8 entries that fill the root FIFO and still hold an
unfinished input afterwards.

In the free environment ``c_settled`` is first reached in step 35, with every
run empty, and ``c_shallow_req`` written as an assertion held in every step up
to 52 in a bounded run of its own. The first request in a settled tree
therefore comes in step 53 or later (and by step 59, as the job of
``shallow_full`` below shows), and the ``shallow`` proof, at depth 48,
checks ``a_shallow`` on no request at all. It would need a depth of at least
54. With a deeper bound, ``tree_shallow.sby`` had checked every step up to 52
after 45 minutes on a machine with a load of about 20 on 8 cores, and each
step cost more than the one before, so ``dv/known_issues.txt`` lists the
proof.

The ``shallow_full`` proof reaches the property for one job shape. Its
environment (``FULL_JOB`` in the wrapper) sends four runs of four keys, one
run per step after the start, and leaves the keys and the output requests
free. The ``settled`` cover run, in the same job, reaches ``c_shallow_req`` in
step 59, which is the first step in which ``a_shallow`` can fail there. The
depth of 62 checks that step and the two after it. In a copy of the RTL whose
stall predictor releases every request without looking at its window,
``shallow_full`` fails in step 59 with a request deferred in cell 2.

The proofs use ``abc bmc3`` and the cover run uses ``smtbmc`` with yices. Each
must finish within 600 seconds, or ``make formal-tree`` fails. On a machine
loaded with other builds, the ``conserve`` proof needed 204 seconds of solver
time up to depth 31, so it is close to the limit there. The wrapper ties the
job opcode to merge, which lets synthesis remove the run-formation state that
the proofs do not reach.
