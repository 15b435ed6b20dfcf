Unit interfaces
===============

The units are connected by the SystemVerilog interfaces in
``rtl/common/if``. This page gives the rules that each side of an interface
relies on. Field widths come from ``ibs_pkg`` and the interface parameters.
``RUN_W`` is ``LEVELS`` and every run index below is a run of the active job.

Conventions
-----------

A ``valid``/``ready`` pair transfers in a cycle where both are high. ``valid``
never depends combinationally on ``ready`` of the same interface, and once
raised it stays high with stable fields until the transfer. An interface
without ``ready`` is a pulse stream that the receiver must take in every cycle.
Fixed read latencies are ``KEYSLOT_RD_LAT`` (2) and ``PAYLOAD_RD_LAT`` (4)
cycles from the request cycle to the cycle in which the data is valid. The key
normalizer's latency is ``KEYNORM_LAT`` (3).

Job control (``ibs_job_if``)
----------------------------

.. list-table::
   :header-rows: 1

   * - Signal
     - Rule
   * - ``start``
     - One-cycle pulse. ``cfg`` is valid from this cycle until the next ``flush``. The engine raises it only while every ``*_idle`` is high.
   * - ``stop``
     - Level, set from the first fatal fault, abort or preempt until ``flush``. Units issue no new AR, AW or tree request, finish what is in flight and then raise their ``*_idle``.
   * - ``flush``
     - One-cycle pulse at the end of every job. Units drop all job state. Tables that need a clearing sweep keep ``*_idle`` low until it is done.
   * - ``*_idle``
     - High when the unit has no job work in flight and can take ``start``. After reset, high once any clearing sweep is done.
   * - ``out_done``
     - Level from the write manager, high once the end of the output stream has been seen and every output burst has its B response. Cleared by ``flush``.
   * - ``in_count``, ``in_sum``
     - Input totals from the read scheduler (entries added in run order at all-``OKAY`` ``RLAST``). Cleared by ``start``.
   * - ``out_count``, ``out_sum``
     - Acknowledged output totals from the write manager. Cleared by ``start``.

Control reads (``ibs_ctrl_rd_if``)
----------------------------------

The job engine requests ``req_beats`` (1 to 4) beats at a 64-byte aligned
``req_addr`` that do not cross a 256-byte boundary, with a tag ``req_tag``.
Up to ``CTRL_TAGS`` (16) control reads can be outstanding. The engine issues
tags in increasing order modulo ``CTRL_TAGS`` and reuses a tag only after that
read's ``rsp_last``. The read scheduler returns the reads in request order,
each only once its final attempt has completed with every beat ``OKAY``. Its
beats follow each other in beat order, with ``rsp_tag`` on every beat and
``rsp_last`` on the final one, and never interleave with another read's.
A read that fails for good returns one pulse with ``rsp_err`` and ``rsp_last``
set and no usable data, and the read scheduler also reports the fault on its
error interface. The run table is fetched with many reads outstanding, so its
1,024 beats do not cost 256 round trips.

Run load (``ibs_run_load_if``)
------------------------------

The engine sends one transfer per run, in run order, for runs 0 to
``num_runs - 1``. ``first`` is the first entry to merge (0 except on resume)
and ``arrived`` the first entry to add to the input totals (0 except on
resume). The read scheduler issues the run's first chunk as soon as the
transfer is taken. A run with ``first == length`` produces a chunk event with
``count`` 0 and ``last`` set and no read.

The output assembler watches the loads through the ``monitor`` modport. In a
merge or resume job it takes ``first`` of every load as the offset of the
run's first output entry, and it ignores the loads of a run-formation job.

In run formation a run index is loaded again within one job. A reload must
follow the chunk event with ``last`` set of the run's previous load. The read
scheduler treats every load as a new run: its fetch state is replaced, its
first chunk is urgent, its chunk numbers start from ``first / 4`` and its
chunks are not chained to those of the previous load. A refill request for a
run with no chunk left is dropped. When a load holds more than one chunk,
staging must have no refill request outstanding for the run when it is
reloaded, because such a request would fetch the new load's second chunk
early. Staging raises no refill in run formation. Only the first
``num_runs`` loads count toward the first chunks that the pick credits wait
for at job start.

Read data into staging (``ibs_beat_if``, ``ibs_chunk_if``)
----------------------------------------------------------

``ibs_beat_if`` carries each R beat of a chunk burst with the run, the key
half and the beat number within the chunk (0 to 3). The beat's entries sit in
entry slots ``beat x entries_per_beat`` upward. ``line_valid`` is set when the
beat carries at least one entry to merge, and ``line`` is then the payload
line it is written to. ``last_lane`` is the lane of the beat's last entry
within the run. Staging writes the payload of every beat with a line and the
normalized keys of every entry in the beat, including slots outside the run,
which the leaf cell never reads. ``ready`` is low only while the payload bank
queue of a beat with a line is full, or for a beat with ``seed`` set while
``ibs_seed_if.ready`` is low.

A beat with ``seed`` set carries the seed entry of a resumed run (entry
``first - 1`` of the run load) in slot ``seed_slot``. Staging sends that
entry's normalized key to the integrity checker on ``ibs_seed_if`` before the
run's first chunk becomes visible. A beat with ``seed_only`` set belongs to a
burst read only for its seed, and staging writes neither its payload nor its
keys. The seed beat must be transferred no later than the last beat of the
run's first chunk, and the first chunk's event must not come before it. A
burst retried after ``SLVERR`` delivers its seed beat again, and the seed beat
of a failed attempt can hold bad data, so the last seed beat before the run's
first chunk event is the one that counts.

``ibs_chunk_if`` makes a chunk visible after its burst completes with every
beat ``OKAY``, in run order within each run, and never before the chunk's last
beat has been transferred on ``ibs_beat_if``. ``first`` is the slot of the
first valid entry (nonzero only for a resumed run's first chunk), ``count``
the number of valid entries from there (0 to 4), ``last`` marks the run's
final chunk and ``number`` is the chunk's index within the run, so entry
``4 x number + slot`` is the entry's offset. Staging forwards the event to the leaf cell as ``avail`` once the
chunk's keys are readable.

Dropped requests (``ibs_refill_if``)
------------------------------------

The read scheduler drops a pick for a run with no chunk left to read and
reports it on ``drop_valid`` with ``drop_run``, one pulse per dropped request,
so staging takes its charge back. Every chunk after a run's first comes as a
pick, including the chunk of a run that holds no line.

Forecast picks (``ibs_pick_if``)
--------------------------------

The read scheduler pulls every request after a run's first chunk from
staging's forecast tree by credit. It pulses ``credit`` once for every pick-ahead slot that it
frees while its urgent queue is empty and every first chunk of the job has
been issued, and staging holds at most the credits it has been given. Staging
sends a pick on ``valid`` only while it holds a credit, so the read scheduler
takes every pick. A pick names the run. At the pick staging has already
tested and cleared the run's waiting bit and charged the chunk to the
admission count. A run that holds no line is picked without the room check,
because it is charged one chunk already. Credits are dropped at ``job.start`` and ``flush``, and kept
through ``stop``.

Line allocation (``ibs_alloc_if``)
----------------------------------

Staging offers ``count`` free payload lines (0 to 32), the four oldest in
``line[0]`` to ``line[3]``. ``count`` is registered and already accounts for
every take before the current cycle. The read scheduler takes ``take_count``
(1 to 4) lines from the front with a ``take`` pulse, never more than
``count``. A line taken belongs to the read scheduler's burst until its
beat has been written, and then to the key that names it.

Key slots (``ibs_keyslot_if``)
------------------------------

Run r has key slot positions 0 to 7, where position ``4 x half + slot`` holds
the key of entry slot ``slot`` of half ``half``. The leaf cell reads positions
``rd_pos_a0`` and ``rd_pos_a1`` of run ``2 x rd_chan`` and ``rd_pos_b0`` and
``rd_pos_b1`` of run ``2 x rd_chan + 1``, and receives the four raw SECDED
codewords ``KEYSLOT_RD_LAT`` cycles later. It corrects them in its own
pipeline. A key written in cycle t is readable by a read issued in cycle t + 1.
The leaf cell also sends the channel one cycle ahead on ``rd_next_chan``:
the value in cycle t - 1 must equal ``rd_chan`` of every read issued in cycle
t. Staging addresses its banks from registered copies of ``rd_next_chan``.

``avail`` tells the leaf cell that ``avail_count`` keys from position
``avail_first`` of run ``avail_run`` are readable, with ``avail_last`` when no
further key of the run will arrive. ``avail_eot`` marks the chunk's last
valid key as a tile end (run formation). The leaf cell owns the per-run read
positions. Runs at or beyond ``num_runs`` are finished without any event.
``avail_chunk`` is the chunk number of the half, which the leaf cell keeps
to name the entry offset of a key fault. Every key slot word holds the
entry's payload tag (``ptag_t``: ``last``, 15-bit ``line``, 2-bit ``pos``)
beside the key, and the tree passes it on with the key. ``pop`` reports every key the leaf
cell pops, so staging can free the key half.

Leaf pops (``ibs_pop_if``)
--------------------------

Every key popped by the leaf cell, with its run, position, entry offset
within the run and corrected key, in pop order. The integrity checker uses it for the input-order check.

Payload reads (``ibs_payload_rd_if``)
-------------------------------------

The output assembler reads payload line ``req_line`` for the entry at
position ``req_pos`` in that line, both taken from the entry's payload tag.
``req_run`` and ``req_offset`` name the entry's run and its offset within the
run, which the assembler counts itself. With ``req_free`` (the tag's
``last``) set, staging returns the line to the free list after the read.
Staging returns the corrected line ``PAYLOAD_RD_LAT`` cycles later, with
``rsp_err`` when a quarter that holds the entry is uncorrectable, which
staging also reports itself with ``req_run`` and ``req_offset``. The
assembler selects the entry's lane from ``req_pos`` and the entry size.
Requests are accepted in every cycle. The final ``fin`` entry makes no
request.

Tree output (``ibs_tree_out_if``)
---------------------------------

The output assembler grants one entry per ``req`` pulse. The tree presents
at most as many entries (``valid`` pulses) as it has been granted. An entry
with ``fin`` set marks the end of the job and is presented once, after every
real entry. ``eot`` marks a tile's last entry in run formation. ``bad`` is
set on every entry from the tree's first ``TREE_PARITY`` or ``KEY_ECC``
report of the job on, and the output assembler then neither reads nor returns the line that the
entry's payload tag names.

Output stream (``ibs_wr_stream_if``)
------------------------------------

Packed 64-byte lines in output order, ``last`` on the final line of each
256-byte burst, ``count`` entries in the line and ``sum``, the sum of their
CRCs (set by the integrity checker). ``runs`` holds the run index of each
entry in the line, lane 0 first, and ``offsets`` its entry offset within the
run, as counted by the output assembler. ``key`` is the normalized key of the
line's last entry, which the checkpoint manager keeps as the last committed
pair. On the checked stream it is the key that the integrity checker derived again from the payload. ``eot``
marks a line whose last entry carries the tile-end flag (run formation), and a
tile end always closes its line. ``bad`` marks a line that
holds an entry with an uncorrectable or out-of-order fault. The write manager
issues no burst that holds a bad line or follows one. A transfer with ``eos``
set carries no data and ends the stream.

Records (``ibs_rec_wr_if``)
---------------------------

Record and checkpoint bursts, sent on the write manager's current AWID.
``beats`` (1 to 4) is given on every beat, with ``last`` on the final one.
``done`` pulses when the burst's B response is ``OKAY``, and ``err`` when it
is not, when it times out, when it is given up with a retired ID, or when no
ID is left.

Seeds and arrived counts (``ibs_seed_if``, ``ibs_arrive_if``)
--------------------------------------------------------------

``ibs_seed_if`` carries the normalized seed key of each resumed run from
staging to the integrity checker, which stores it as the run's previous key.
``valid`` is a pulse that the checker takes in every cycle. The checker keeps
``ready`` high only while it can take every seed whose beat staging accepts in
that cycle, so staging accepts a seed beat only while ``ready`` is high.
``ibs_arrive_if`` pulses once for each chunk added to the input totals, with
the new length of the run's counted prefix, so the checkpoint manager's
arrived-count table always matches the totals. The pulse comes in the same
cycle as the chunk event. A chunk that adds no entry (wholly below
``arrived``) and a seed-only burst send no pulse, so the table keeps the
loaded arrived count for them. A run's pulses come in chunk order with
increasing counts, and start again after a reload.

Run formation (``ibs_rf_if``)
-----------------------------

In a run-formation job staging passes the normalized keys of every R beat on
``rf.key_*`` (leaf run and beat number, four lanes as for the key slots) to
the run former instead of writing them into the key slots. ``rf.key_tag``
holds the payload tag of each lane's entry, the beat's line and the entry's
position in it, with ``last`` clear. Lanes that carry no entry of the beat
are ignored. Staging sends ``rf.chunk_*`` at the time it would otherwise
announce the chunk to the tree, so the event follows the chunk's last key by
at least one cycle.

The run former writes the sorted keys of one leaf on ``rf.wr_*``, four keys
with their tags into key half ``wr_half``, and staging writes them as a
16-byte-entry beat, tags included. Every entry of a line belongs to one group
of 16, and the tree keeps the group's sorted order among them, so the former
sets ``last`` in ``wr_tag`` on the key of each line that comes last in the
group's sorted order. The output assembler returns the line when it reads
that key. ``rf.avail_*`` follows each write by one cycle, and staging
forwards it to the tree as ``keys.avail_*`` one cycle later, including
``avail_eot``, because its key slot banks register their write port. Empty
leaves are announced with ``avail_count`` 0, ``avail_last`` set and no write.

The run former also drives the run loads of a run-formation job, which the
job engine passes to the read scheduler in place of its own.

Resume seeds (``ibs_job_if.seed``)
----------------------------------

``seed`` is valid from ``start`` to ``flush``. For a resumed job it holds the
loaded checkpoint's output and input totals, the last committed pair and
``tiles_done``, and every unit that keeps a total or an order check starts
from it. For any other job it is zero.

Errors and events
-----------------

Each unit owns one ``ibs_err_if`` and raises ``err.valid`` for one cycle per
fatal fault. Each unit also drives an ``evt_t`` output in which it sets only
its own event bits. The top level ORs them into the CSR block.
