Run former
==========

The run former turns an unsorted input array into sorted tiles that the merge
tree merges in local mode. It loads the input one chunk of four entries per
leaf, collects the normalized keys of every group of 16 consecutive entries in
its group assembly buffer, sorts each complete group on (key, position within
the group) and writes the sorted keys into the key halves of the group's four
leaves. The payload stays in the pool line where it landed, and every key
carries that line and its position in it as its payload tag. The tree then
merges the 2,048 leaves of one tree half into one sorted run of 8,192 entries,
while the former fills the other half with the next tile.

The unit is ``ibs_run_former`` (``rtl/runform.f``). It contains
``ibs_rf_fetch`` (chunk loads), ``ibs_rf_gab`` (group assembly buffer),
``ibs_rf_sort_net`` (sorting network) and ``ibs_rf_place`` (leaf writes, leaf
announcements and the last-in-line flags).

Ports
-----

.. list-table::
   :header-rows: 1

   * - Port
     - Modport
     - Use
   * - ``job``
     - ``ibs_job_if.rf``
     - ``start``, ``stop``, ``flush``, ``cfg`` and ``seed.tiles_done`` in, ``rf_idle`` out
   * - ``load``
     - ``ibs_run_load_if.engine``
     - One run load per leaf chunk, to the read scheduler
   * - ``rf``
     - ``ibs_rf_if.rf``
     - Normalized keys with their payload tags and chunk events from staging, sorted key writes with tags and leaf announcements to staging
   * - ``root_eot``
     - input
     - Pulse for every tile end that leaves the tree root
   * - ``err``
     - ``ibs_err_if.src``
     - ``RF_ECC`` faults
   * - ``evt``
     - ``evt_t``
     - ``ecc_key_corr`` and ``ecc_key_uncorr`` for group assembly buffer words
   * - ``active``
     - output
     - A run-formation job is forming tiles (``RF_STATUS.ACTIVE``)

Parameters are ``LEVELS`` (12 product, 8 layout build), ``KEY_W`` (132) and
``GROUPS`` (64). A tile holds ``4 x 2**(LEVELS-1)`` entries, which is 8,192 in
the product and 512 in the layout build.

Tiles and leaves
----------------

Tile t of a job covers input positions ``t x 8,192`` to ``t x 8,192 + 8,191``.
Within a tile, input position p goes to leaf ``(p mod 8,192) / 4`` of the
tile's tree half, so leaf ``(t mod 2) x 2,048 + lane`` holds the chunk at
``4 x lane`` of tile t, and the 16 entries of group g sit in leaves ``4g`` to
``4g + 3`` of that half. Tile numbers in this section count from the first
tile that the job forms, so a resumed job starts in the left half.

The former issues one run load per leaf in input order. The load's base is
``src_addr + p x entry_size``, its length is 4 (less for the last chunk of
the job), and ``first`` and ``arrived`` are 0. Because ``src_addr`` is aligned
to four entries, every load is one burst that stays inside a 4 KiB page. The
first load of tile t + 2 waits until ``root_eot`` has been seen for tile t,
because tile t + 2 uses the same leaves. The first load of tile t + 1 also
waits until every chunk of tile t has completed (``rf.chunk_valid``), so the
job's input count stops at exactly every tile boundary and the job engine can
take the input totals of a tile checkpoint there. The first load of every
group also needs a free group slot.

Each leaf takes one chunk per tile. Its keys go to key half
``(t / 2) mod 2``, so the key positions of a leaf alternate from tile to tile
as the tree expects. The sorted positions 0 to 3 of a group go to its first
leaf, 4 to 7 to the second, and so on. The announcement on ``rf.avail_*``
follows the key write by one cycle and has these fields:

.. list-table::
   :header-rows: 1

   * - Field
     - Value
   * - ``avail_first``
     - ``4 x key half``
   * - ``avail_count``
     - Entries of the leaf in this tile, 1 to 4
   * - ``avail_eot``
     - 1
   * - ``avail_last``
     - 1 when no later tile reaches this leaf

Leaves that no tile of the job reaches are finished by a sweep in
``ibs_rf_place``, which starts three cycles after ``job.start``. It announces
each of them with count 0, ``last`` set and ``eot`` clear, one per cycle:
first the lanes of the left half past those that the half's first tile
reaches, then those of the right half. No group is sorted until the sweep has
ended, which takes at most ``2 x 2**(LEVELS-1) + 2`` cycles (4,098 in the
product). With these rules every leaf is finished once its last tile has left
the root, so the tree ends the job after the last tile.

A resumed job whose checkpoint has every tile done, as a failed run-table
write leaves it, forms no tile. It issues no load, even when the last tile is
short, and every leaf gets the empty announcement.

Group assembly
--------------

The group assembly buffer holds ``GROUPS`` groups of 16 keys in four
``ibs_ram_1r1w`` banks, one per entry slot of a chunk. Each word holds a key
and the line and position of its payload (17 bits, ``rf.key_tag`` without its
``last`` flag) under one SECDED (158,149) code. Staging passes the normalized
keys and tags of every R beat on ``rf.key_*`` with the beat's leaf and beat
number, and the former writes them into row ``leaf mod 4`` of the group's
slot. A group occupies slot
``(t x G + g) mod GROUPS``, where G is the number of groups in a tile. Staging sends ``rf.chunk_*`` once a chunk's
burst has completed with every beat ``OKAY``, at least one cycle after the
chunk's last key. Keys of a retried burst are simply written again, and only
the chunk event counts. Bursts can complete in any order.

Groups are sorted in input order. A group is sorted once all of its chunks
have arrived. Its four rows are read in four cycles, corrected, and launched
into the network together. A new group can start every seven cycles, which is
more than twice the rate at which the tree consumes entries.

Slots are claimed in order by the first load of each group and released when
the group is read, so at most ``GROUPS`` groups are loaded and unsorted at a
time. With 64 slots, 1,024 entries can be in flight, which covers the
500-cycle read latency at one entry per cycle.

Each bank registers its write enable, address and codeword in the macro tiles
(``REG_WRITE`` of ``ibs_ram_1r1w``), so a key reaches the macros one cycle
after it arrives on ``rf.key_*``. The register is needed because
``rf.key_run`` comes straight from a staging register that also drives the
staging's own memories, and the buffer takes the low bits of the run as its
write address without any logic between. A group is read at least three
cycles after its last key, and the tile forwards a late write to a read of the
same word in any case. The RTL memory model writes without the register, so in
simulation a key lands in the cycle after it arrives, as before.

Sorting network
---------------

``ibs_rf_sort_net`` is a Batcher odd-even merge sort of 16 inputs with ten
layers of compare-exchange elements. Each element compares
``{pad, key, position}`` (137 bits), so every element is distinct and equal
keys keep their input order. Entries beyond the end of a short group have
``pad`` set and sort last. Every layer takes two register stages: the first
compares the upper 69 bits and the lower 68 bits separately, and the second
combines the two results and swaps. No stage is deeper than a 72-bit compare.
The network accepts a group in every cycle and has a latency of 20 cycles.

The payload locations and the group's placement fields take no part in the
compare, so they do not pass through the layers. They are written to a
32-word RAM (``u_side``, 286 bits wide) when the group enters and read back
19 cycles later, as the group enters the last swap. Each output then takes
its location from that word by the source position that it carries. The
network never stalls, so the read slot is always the slot written 19 cycles
before, and 32 slots hold every group in flight at one group per cycle.

Payload tags
------------

Each sorted key is written with its payload tag on ``rf.wr_tag``, and staging
stores the tag in the key slot beside the key, so the tree carries it to the
output assembler, which reads the payload line that the tag names. The entries
of one line all belong to one group, because a line holds one beat and a beat
never crosses a chunk. The tree keeps the group's sorted order among them (a
key tie between two leaves is broken by the lower leaf, which holds the lower
sorted positions). When a sorted group reaches the placement, the former
therefore sets ``last`` on every key whose line no later key of the group
uses, and the assembler returns the line to the pool when it reads that key.
The compare is done on the 15-bit line numbers of the valid keys of the group
in one cycle, so a 64-byte entry, which has a line of its own, always has
``last`` set.

Stop, flush and reset
---------------------

With ``job.stop`` high the former issues no new load, starts no new group and
ends the sweep of unreached leaves. Groups already in the network are placed.
After the first cycle of the stop at most one empty announcement follows (the
one already registered), and a sweep that is due while the stop is high does
not start. The remaining leaves of a stopped job therefore stay unannounced.
No unit waits for them, and the flush clears the tree's leaf table, so the
next job, a resume included, sweeps its own leaves in full.

``rf_idle`` rises once no load is waiting and the network and the placement
are empty. This must happen within 40 cycles of the first cycle of
``job.stop``, because a group read just before the stop still passes the
buffer rows, the 20-cycle network and the placement. During the sweep no group
is in flight, so ``rf_idle`` must rise within 4 cycles. ``job.flush`` clears
the group table, the tile counters and every pipeline valid bit in one cycle.
``rst_n`` does the same, and from the first cycle of reset ``load.valid``,
``rf.wr_valid``, ``rf.avail_valid`` and ``err`` are low.

Faults
------

An uncorrectable word among the valid entries of a group ends the job with
unit run former (9) and code ``RF_ECC`` (0x70). ``run`` is the tile number
counted from the start of the input, so a resumed job reports the same tile
as an uninterrupted one, and ``offset`` is the entry's position within the
tile. The group is not placed, and the former starts no further group. Rows
beyond the end of a short group are never checked, because they may hold
words that were never written. A word whose payload location fails is
reported in the same way, with the entry's own position.

Only the first fault of a job is reported. A corrected word pulses
``evt.ecc_key_corr``, so ``ECC_KEY_CORR`` counts it with the key slot
corrections.

Planting a fault
~~~~~~~~~~~~~~~~

A top-level testbench can end a run-formation job with ``RF_ECC`` by flipping
two data bits of one word of the group assembly buffer below the ``ibs_top``
instance.
Tiles are counted from the first tile that the job forms, and ``rf_link`` is
the ``ibs_rf_if`` instance in ``ibs_top``.

.. list-table::
   :header-rows: 1

   * - Memory
     - Path below ``ibs_top``
     - Word
     - Flip window
   * - Group assembly buffer, bank q (entry slot q of a chunk, 0 to 3)
     - ``u_run_former.u_gab.g_bank[q].u_ram.g_model.mem``
     - ``4 x ((t x G + g) mod 64) + leaf mod 4`` for group g of tile t
       (G = 512 groups per tile). 158 bits, key in bits 0 to 131, payload position in bits 132 and 133, line in bits 134 to 148.
     - From ``rf_link.chunk_valid`` of the leaf's chunk until the group is read.
       Flipping in the cycle of that chunk event is always in time.

Timing
------

The unit is synthesized at ``LEVELS=12`` through ``ibs_runform_syn``, which
launches every input from a register as the neighbouring units do in the
block::

   make synth SYN_TOP=ibs_runform_syn SYN_PARAMS="LEVELS 12" SYN_EXTRA=dv/unit/runform/ibs_runform_syn.sv JOBS=2

These are its figures before placement, with slack in ps, before and after
the buffer registered its write:

.. list-table::
   :header-rows: 1

   * - Figure
     - Before
     - After
   * - Cells
     - 160,306
     - 165,902
   * - Flip-flops (``u_gab``)
     - 50,120 (608)
     - 51,424 (1,912)
   * - Macros
     - 24 ``fakeregfile_128x64`` and 7 ``fakeregfile_32x46``
     - the same
   * - Worst register path
     - 812.6, ``tiles_out`` through the load issue to the group table
     - 801.1, ``tiles_out`` to the group table
   * - Failing endpoints
     - 0
     - 0
   * - Load on each ``rf.key_run`` register
     - 24 macro address pins, 295.6 ps gate delay
     - 4 flip-flops, 103.4 ps
   * - Worst path into a buffer macro write pin
     - 1,308.5, ``rf.key`` through the encoder
     - 1,898.0, from the registered write enable

The wrapper does not reproduce the failure of the full-size synthesis, where
``rf.key_run`` is driven out of the staging, which also loads it with its
last-key table, and the buffer's 24 macros hung on the same net. The added
flip-flops are the write and forwarding registers of the four tiles. In the
full-size ``make synth`` on the RTL of commit ``e7ff5c4`` no endpoint of
``u_run_former`` fails, and its worst register path, from ``rf.key_run`` in
the staging to the forwarding registers of the buffer's first bank, keeps
28.1 ps.

Verification
------------

``make test-run-former`` runs three testbenches under Verilator. The bound
checker ``dv/checkers/ibs_runform_chk.sv`` runs in ``tb_run_former``.

``tb_rf_sort_net`` drives every one of the 65,536 patterns of 0 and 1 keys
into the network back to back, which by the 0-1 principle covers every order
of 16 keys, and then 40,000 random groups with few distinct keys, keys that
differ only in the upper or the lower compare half, and short groups. Every
key has a random 17-bit payload location beside it. Each output is compared
with a stable selection sort in the testbench, and each location must leave
with its key.

``tb_rf_place`` runs ``ibs_rf_place`` through its layout wrapper
``ibs_rf_place_wrap`` at ``LEVELS`` 8 and 12. It sweeps after the edge lane
counts (0 and the whole half in each half) and after random ones, and compares
the empty announcements with the unreached leaves of both halves in order and
one per cycle within a half. It then stops 40 sweeps, the first one cycle
before ``sweep_go``, the next two with it and one cycle after it, and the rest
at random points up to the end of the sweep. After every stop ``sweeping``
must be low one cycle later and ``busy`` two cycles later, no more than one
empty announcement may follow, a ``sweep_go`` during the stop must start
nothing, and after the flush a new sweep must announce every unreached leaf.
Groups of 16, 5 and 1 entries sent during a stop must still be written and
announced.

``tb_run_former`` runs at ``LEVELS`` 8 and 12 with models of the read
scheduler and staging (random load back-pressure, chunks completing in random
order after up to 2,000 cycles, retried bursts whose first keys are garbage)
and of the tree (key slots, leaf announcements and ``root_eot`` after a random
delay). For every tile it checks each leaf announcement against the rules
above and compares the keys of every group with a stable sort of the input.
For every complete job it counts the empty announcements of each half against
the leaves that the half's first tile does not reach. For every stopped job it
checks the ``rf_idle`` bound and the empty announcements after the stop given
under Stop, flush and reset.
The staging model gives every beat its own line and sends each key's tag. The
bench computes the expected tag of every placed key from its own sort, with
``last`` set on the key of each line that no later key of the group in that
order uses, and compares it with the tag written on ``rf.wr_tag``. It runs
these cases:

.. list-table::
   :header-rows: 1

   * - Case
     - Jobs
   * - Sizes
     - 1, 15, 16, 17, tile - 1, tile, tile + 1, 2 tiles, 3 tiles - 7 and 5 entries, over all entry sizes and key patterns
   * - Disorder
     - 6 tiles + 9, 3 tiles and 2 tiles + 333 entries with late, reordered and retried chunks and a slow root
   * - Steady state
     - 8 tiles with an always-ready memory and root, rate printed as ``rf_unit_rate``
   * - Resume
     - Starting at tile 2 of 5 tiles + 3 entries, and at tile 3 of 4 tiles. Starting with every tile done, as after a failed run-table write, for 2 tiles + 50 entries and for 3 full tiles (no load, every leaf announced empty)
   * - Stop
     - A stop in mid-tile, drain to ``rf_idle``, flush, then a clean job
   * - Sweep stop
     - Stops 40 cycles after the start of a 5-entry job (left half of the sweep), ``2**(LEVELS-2) x 3`` cycles after the start of a 62-entry job (right half), one cycle after the start of a 16-entry job (before the sweep) and 60 cycles after the start of a job resumed at tile 2 of 2 tiles + 50 entries, each followed by a flush and a complete job
   * - Reset
     - A reset in mid-tile, then a clean job
   * - Faults
     - In the group assembly buffer a corrected key bit, an uncorrectable key (tile and offset checked, group not placed) and a double-bit error beyond the last entry (no fault). A corrected bit of a payload location (counted, tags right) and, in a job resumed at tile 1, an uncorrectable location (tile and the entry's own offset checked)

The checker asserts that loads are held until taken and none starts after a
stop, group slots are claimed only when free, every chunk event belongs to a
claimed and incomplete group, groups enter the network at most every other
cycle and never overrun the placement, each non-empty announcement follows
its key write, empty announcements carry ``last``, a fault is reported once,
and the outputs are quiet from the first cycle of reset. A second checker in
the same file, bound to ``ibs_job_runform``, asserts that a tile commits when
the output count equals its boundary exactly, with the input sum of that
boundary already taken, that the snapshot queue never overflows, and that the
input and output sums at every committed boundary are equal. Every top-level
run-formation case runs these assertions.

``make test-run-former-macros`` builds ``tb_run_former`` at ``LEVELS`` 8 with
``IBS_ASAP7`` defined, so the buffer and the side RAM of the network are tiled
onto the macro models as in synthesis, and the registered buffer write is
simulated. It runs every case above except the faults, because those flip
words of the RTL memory model, which this build does not contain.

At the top level, three targets run cases from the reference model
(``make cases-future`` writes them, each target generates its own):

.. list-table::
   :header-rows: 1

   * - Target
     - Job
     - Result
   * - ``test-top-runform-1tile``
     - One full tile of 64-byte entries
     - pass
   * - ``test-top-runform-short-last``
     - Two full tiles and one of 777 entries, then a job of 5 entries
     - pass
   * - ``test-top-runform-32tiles``
     - 32 tiles of 16-byte entries, rate target 0.85 entries per cycle
     - output and records correct, rate 0.948 over the whole output

Rate
~~~~

``dv/checkers/ibs_rf_perf_chk.sv`` prints, for every run-formation job at
the top level, the cycles in which each tile is loaded, placed and output,
and breaks down the former's load port and the tree root over the tiles from
2 to the third last. On the current RTL ``test-top-rf-perf-64b`` (500-cycle
reads, 64-byte entries, 32 tiles) gives these figures:

.. list-table::
   :header-rows: 1

   * - Figure
     - Value
   * - Entries per cycle, tiles 2 to 29
     - 0.941
   * - Cycles to output one tile
     - 8,203 to 8,205
   * - Root cycles with an entry out, waiting for the tile to be placed, waiting for the tree
     - 94.1%, 3.8%, 2.1%
   * - Former load port: load taken, held by the read scheduler, waiting for tile t - 2, no free group slot
     - 23.5%, 18.3%, 11.5%, 41.5%

The tree now outputs a tile at one entry per cycle, and the loads of the next
tile set the rate. Before that, the 32-tile case gave 0.637, below the 0.85
target, because the merge tree in local mode set it. These are the figures of
that time from ``test-top-rf-perf-64b`` (500-cycle reads) and
``test-top-rf_tile_ends`` (20-cycle reads, 16-byte entries, 8 tiles):

.. list-table::
   :header-rows: 1

   * - Figure
     - ``rf-perf-64b``
     - ``rf_tile_ends``
   * - Cycles to output one tile, tiles 1 to the second last
     - about 12,980 (0.631 entries per cycle)
     - about 13,010 (0.630)
   * - Same, first tile and last tile
     - 13,020 and 8,192
     - 8,268 and 8,192
   * - Cycles to load a tile, from its first load to its last leaf placed
     - about 8,750
     - about 5,200
   * - Root cycles with an entry out
     - 63.1%
     - 63.0%
   * - Root cycles waiting for the tile to be placed
     - 0%
     - 0%
   * - Root cycles with the tile placed and no entry from the tree
     - 36.9%
     - 37.0%
   * - Former load port: load taken, held by the read scheduler, waiting for tile t - 2 to leave the root
     - 15.8%, 46.6%, 37.6%
     - 15.7%, 23.6%, 60.7%
   * - Cycles with every ARID taken
     - 60.6%
     - 0%
   * - Sorting network, cycles with a group entering
     - 3.9%
     - 3.9%
   * - Leaf writes, cycles with a key write
     - 15.8%
     - 15.7%
   * - Output, cycles with a W beat, and with output back-pressure at the root
     - 63.1%, 0%
     - 15.7%, 0%

Loading and output overlap as intended. In ``test-top-rf-perf-64b`` the
loads of tile 2 run from cycle 21,828 to 29,933, while tile 1 is output from
21,827 to 34,808. A tile is output at one entry per cycle only when the other
tree half is not being filled at the same time (the last tile, and the first tile of the
20-cycle case, whose successor was placed before it started). The tree alone
shows the same: ``test-tree-local-rate`` (always-ready leaves, 8 tiles, LEVELS
12) outputs tiles 1 to 6 at 0.623 entries per cycle and tile 7 at 1.000. In
that run the leaf cell takes, per tile, 8,192 requests of which 2,048 find
both leaves past their tile end and defer, and 2,048 fill retries for the
next tile in the other half. Every deferral takes a compare slot, so the leaf
cell needs 10,240 slots for 8,192 entries (cell 11 needs 9,216). Reaching the
target needs deferrals that take no compare slot, as the architecture
assumes, which is a change to the tree cell. With a tree at one entry per
cycle, loading a tile (about 8,750 cycles with 64-byte entries and 500-cycle
reads) would set the rate at about 0.93.

Job engine
----------

``ibs_job_runform`` in the job engine counts committed tiles and writes the
formed run table. A tile is committed once the acknowledged output count
reaches its end. Each commit pulses ``rf_tile`` for ``RF_TILES``, and the count
of committed tiles, seeded with ``tiles_done`` of a resumed job, is shown in
``RF_STATUS`` until the next run-formation job starts. After the end-of-job
count and checksum checks pass, the run table is written on the record port
in bursts of up to four beats of four entries, with byte strobes that leave
every byte past the last entry unwritten. A write error on the table fails the
job with unit write manager and code ``WR_RESP``.

With every commit, ``ibs_job_runform`` also takes the totals at that tile
boundary for the checkpoint. The output count and sum are read from the write
side in the cycle the count reaches the boundary. The input sum of the
boundary is taken when the job's input count equals it, which the load rule
above makes exact, and waits in a four-deep queue until the tile commits. At
job start the four totals are loaded from the seed.

.. list-table::
   :header-rows: 1

   * - Output
     - Value after the commit of tile t
   * - ``tiles_done``
     - t + 1
   * - ``boundary_out_count``, ``boundary_in_count``
     - ``min((t + 1) x 8,192, num_entries)``
   * - ``boundary_out_sum``
     - Output checksum of every entry of tiles 0 to t
   * - ``boundary_in_sum``
     - Input checksum of every entry of tiles 0 to t

``test-job`` checks these outputs on ``ibs_job_runform`` alone for a job
resumed at tile 2 of 5 with a short last tile, with the input a tile ahead of
the output, and then for a resume of the same job with every tile done, whose
boundary counts must equal ``num_entries``. The checkpoint manager writes
them into the checkpoint of a stopped run-formation job, and a resume
continues from that tile boundary (``doc/checkpoint.rst``, Run formation).
