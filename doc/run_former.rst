Run former
==========

The run former turns an unsorted input array into sorted tiles that the merge
tree merges in local mode. It loads the input one chunk of four entries per
leaf, collects the normalized keys of every group of 16 consecutive entries in
its group assembly buffer, sorts each complete group on (key, position within
the group) and writes the sorted keys into the key halves of the group's four
leaves. The payload stays in the staging slot where it landed. The tree then
merges the 2,048 leaves of one tree half into one sorted run of 8,192 entries,
while the former fills the other half with the next tile.

The unit is ``ibs_run_former`` (``rtl/runform.f``). It contains
``ibs_rf_fetch`` (chunk loads), ``ibs_rf_gab`` (group assembly buffer),
``ibs_rf_sort_net`` (sorting network) and ``ibs_rf_place`` (leaf writes, leaf
announcements and the payload tag table).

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
     - Normalized keys and chunk events from staging, sorted key writes and leaf announcements to staging
   * - ``tag``
     - ``ibs_rf_tag_if.rf``
     - Payload entry of a placed key, for the output assembler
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
the job), and ``first`` and ``arrived`` are 0. The first load of tile t + 2
waits until ``root_eot`` has been seen for tile t, because tile t + 2 uses the
same leaves. The first load of every group also needs a free group slot.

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

Leaves that no tile of the job reaches get an announcement with count 0,
``last`` set and ``eot`` clear when the job starts, one per cycle, before the
first group is sorted. With these rules every leaf is finished once its last
tile has left the root, so the tree ends the job after the last tile.

Group assembly
--------------

The group assembly buffer holds ``GROUPS`` groups of 16 keys with SECDED
(141,132) in four ``ibs_ram_1r1w`` banks, one per entry slot of a chunk.
Staging passes the normalized keys of every R beat on ``rf.key_*`` with the
beat's leaf and beat number, and the former writes them into row
``leaf mod 4`` of the group's slot. A group occupies slot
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

Payload lookup
--------------

A tree entry carries the key slot position ``{half, slot}`` of its key as its
tag, and a key slot word has no spare bits for the payload position. The
former therefore writes, with every leaf, a tag table entry that gives for
each key position the group position of the key's entry (4 bits) and the
payload half that its chunk landed in. The table has
``2 x 2**LEVELS`` words of 20 bits in one ``ibs_ram_1r1w``.

The output assembler sends the run and key slot position of every root entry
on ``tag.req_*``. ``RF_TAG_LAT`` (2) cycles later the former returns the
payload entry: run ``4 x (run / 4) + position / 4``, the recorded half, and
slot ``position mod 4``. A tag entry stays valid until the same leaf is
written again two tiles later, which cannot happen before its tile has left
the root.

Stop, flush and reset
---------------------

With ``job.stop`` high the former issues no new load and starts no new group.
Groups already in the network are placed. ``rf_idle`` rises once no load is
waiting and the network and the placement are empty. ``job.flush`` clears the
group table, the tile counters and every pipeline valid bit in one cycle.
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
words that were never written. A corrected word pulses ``evt.ecc_key_corr``,
so ``ECC_KEY_CORR`` counts it with the key slot corrections.

Verification
------------

``make test-run-former`` runs two testbenches under Verilator, with the bound
checker ``dv/checkers/ibs_runform_chk.sv``.

``tb_rf_sort_net`` drives every one of the 65,536 patterns of 0 and 1 keys
into the network back to back, which by the 0-1 principle covers every order
of 16 keys, and then 40,000 random groups with few distinct keys, keys that
differ only in the upper or the lower compare half, and short groups. Each
output is compared with a stable selection sort in the testbench.

``tb_run_former`` runs at ``LEVELS`` 8 and 12 with models of the read
scheduler and staging (random load back-pressure, chunks completing in random
order after up to 2,000 cycles, retried bursts whose first keys are garbage)
and of the tree (key slots, leaf announcements and ``root_eot`` after a random
delay). For every tile it checks each leaf announcement against the rules
above, compares the keys of every group with a stable sort of the input, and
looks up the payload of every placed key. It runs these cases:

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
     - Starting at tile 2 of 5 tiles + 3 entries, and at tile 3 of 4 tiles
   * - Stop
     - A stop in mid-tile, drain to ``rf_idle``, flush, then a clean job
   * - Reset
     - A reset in mid-tile, then a clean job
   * - Faults
     - A corrected word, an uncorrectable word (tile and offset checked, group not placed) and a double-bit error beyond the last entry (no fault)

The checker asserts that loads are held until taken and none starts after a
stop, group slots are claimed only when free, every chunk event belongs to a
claimed and incomplete group, groups enter the network at most every other
cycle and never overrun the placement, each non-empty announcement follows
its key write, empty announcements carry ``last``, a fault is reported once,
and the outputs are quiet from the first cycle of reset.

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
     - output and records correct, rate 0.637 (missed)

The 32-tile rate is below the 0.85 target. In local mode the root no longer
waits for a head in the half it is not draining, and
``test-top-runform-32tiles`` now reaches 0.637 entries per cycle.
``test-top-rf-perf-16b`` and ``test-top-rf-perf-64b`` reach 0.637 and 0.638.
Their idle breakdown puts the root idle with no free ARID in about 34% of the
steady-state window, but ``test-top-rf_tile_ends`` reaches only 0.694 with
20-cycle reads, so the read IDs are not the only limit. The remaining cause
has not been found.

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

The tile count and the commit pulse are not yet connected to the checkpoint
manager. A stopped run-formation job therefore gets the same per-run
checkpoint as a merge job, not the tile-boundary checkpoint that the
interface specification asks for, and a run-formation job cannot be resumed.
