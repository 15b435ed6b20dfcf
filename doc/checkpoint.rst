Checkpoint and resume
=====================

The checkpoint manager is not built yet. This page fixes the rules it will be
built and tested to, beside the memory format in the interface specification.

Committed and arrived counts
---------------------------

Two tables of 256 lines of 512 bits hold the per-run counts for 4,096 runs, 16
runs to a line. The committed-count table advances as output bursts are
acknowledged, from the commit queue, at two entries per cycle or more. The
arrived-count table has a write enable per 32-bit lane and is written when a
chunk is added to the input totals, so it always equals the prefix that the
totals cover. Both tables are read at one line per cycle when the checkpoint is
written, so the counts take 512 beats.

Budget
------

The checkpoint must be written, and the block idle, within 4,096 cycles of the
last outstanding AXI response.

.. list-table::
   :header-rows: 1

   * - Step
     - Cycles
   * - Drain a full commit queue of 2,048 entries at two per cycle
     - 1,024
   * - Header and count lines (4 + 512 beats)
     - 516
   * - B response of the last checkpoint burst (memory model latency)
     - 500
   * - Error and completion records and their B response
     - about 560
   * - Total
     - about 2,600

The commit-queue drain and the count writes overlap only where the table line
being written has no pending update, so the figure above assumes no overlap.

Special cases
-------------

A job whose end-of-job count or checksum check fails writes a checkpoint with
every committed count, every arrived count, the input totals and the last
committed pair set to zero, so a resume recounts every input entry.

A run-formation job checkpoints the last fully committed tile boundary
(``tiles_done``) with the input and output totals at that boundary. Per-run
committed counts cannot describe a partly merged tile, because a leaf holds
sorted keys of a tile rather than a run in memory. A resume forms the tile
after the boundary again from its start.

Write responses of the checkpoint and of the records use AWID 1, so a lost B
on the output AWID never holds them back. A write that times out stays in the
issue-order queue of its AWID marked stale, and its late B is dropped.
