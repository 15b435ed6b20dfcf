Ironbridge-Sort verification
============================

The block is verified at three levels: unit testbenches for every unit, the
merge tree's own testbench and proofs, and a top-level testbench that runs
cases produced by the reference model. Every test is self-checking on fixed
seeds, runs with assertions on and from random initial state, and ends on a
cycle watchdog. ``make test`` runs them all and prints one verdict per
target, and ``dv/known_issues.txt`` lists the targets that are allowed to fail
with their reasons.

Test plan
---------

.. list-table::
   :header-rows: 1

   * - Feature or case
     - Target
   * - Merges of 1, 2, 7 and 4,096 runs, runs of length 0 and 1, all keys equal over 4,096 runs
     - ``test-top-merge_*``, ``test-top-runs_len0_len1``, ``test-top-all_equal_4096``, ``test-tree-equal``
   * - Every key type, width, order and null mode, NaN, -0.0 and +0.0 (R10)
     - ``test-keynorm``, ``test-top-types_16b``, ``_32b``, ``_64b``
   * - Descriptor and run-table checks
     - ``test-top-bad_desc``, ``test-top-bad_run_entry``, ``test-job``
   * - Unsorted run reported with its offset
     - ``test-top-unsorted_run``, ``test-integrity``
   * - ``SLVERR`` retried once and twice, a third ``SLVERR`` (R5)
     - ``test-top-slverr_last_4095_x1``, ``_x2``, ``_x3``, ``test-read``
   * - ``DECERR``, failed control reads
     - ``test-top-decerr_run``, ``test-top-ctrl_read_faults``
   * - A read and a B response that never answer (R4, S3)
     - ``test-top-rd_noresp``, ``test-top-wr_nob``, ``test-read``, ``test-write-mgr``
   * - B error on an output burst, full error ring
     - ``test-top-wr_bresp_err``, ``test-top-eq_full``
   * - A resume of a checkpoint area that holds no valid checkpoint
     - ``test-top-unsupported_resume``
   * - Reset in mid-traffic, and an access waiting as reset ends that the ports take at the first edge at which they accept and never earlier
     - ``test-top-reset-mid``, ``test-top-reset-first``, unit benches
   * - Reset while the read port, the write port or the AXI-Lite port is busy, late responses on each AXI4 port waiting as reset ends and taken at the first edge at which the ports accept (``RD_STRAY``, ``WR_STRAY``), then a correct run
     - ``test-top-reset-rd``, ``test-top-reset-wr``, ``test-top-reset-wr-nolate``, ``test-top-reset-axil``
   * - A B that times out and arrives late during the drain or during the next job, counted in ``WR_STRAY``, with the checkpoint and the next job checked, and a late B with later bursts of its ID waiting behind it
     - ``test-top-ckpt_wr_late_drain``, ``test-top-ckpt_wr_late_next``, ``test-top-ckpt_wr_late_mid``
   * - SECDED on the integrity checker's output FIFO and the write manager's data FIFO (``OUT_ECC``, ``OUT_CORR``)
     - ``test-top-ckpt_out_ecc_checked``, ``test-top-ckpt_out_ecc_write``
   * - Run formation of more than 4,096 tiles (``DESC_BAD``), run-formation checkpoints with a wrong ``in_count`` or ``in_sum`` (``CKPT_BAD``), ``RF_STATUS`` after a resume
     - ``test-top-rf_desc_tiles``, ``test-top-rf_ckpt_in_bad``, ``test-top-rf_status_resumed``, ``test-model-rf-edges``
   * - Protocol rules on all three AXI ports
     - ``dv/checkers/ibs_axi_chk.sv`` and ``ibs_axil_chk.sv`` in every top-level test
   * - SECDED on staging payload and key slots, corrected and uncorrectable
     - ``test-staging``, ``test-tree-ecc``
   * - SECDED on the integrity checker's last-key table (``ORDER_ECC``)
     - ``test-integrity``
   * - SECDED on the output assembler's count table: two bits flipped in a run's word mid-merge (``OFFSET_ECC`` with the run and offset 0xFFFFFFFF, nothing committed from the entry's burst on, checkpoint, then a good resume), and one bit flipped (corrected, ``OFFSET_CORR`` = 1, good output)
     - ``test-out-asm``, ``test-top-ckpt_offset_ecc``, ``test-top-ckpt_offset_corr``
   * - SECDED on the free-line list of the payload pool at every entry size (``FREE_ECC`` with run 0 and offset 0 and a good resume, or a corrected word counted in ``FREE_CORR``)
     - ``test-top-pool_free_ecc`` (64 bytes), ``test-top-pool_free_ecc_16b``, ``_32b``, ``test-top-pool_free_corr_16b``, ``_32b``
   * - Entry offsets in the records of ``IN_ORDER``, ``OUT_ORDER``, ``ORDER_ECC`` and ``PAY_ECC``, per-tile output order, resume seeds of both order checks
     - ``test-integrity``, ``test-staging``, ``test-out-asm``, and at the top level the checkpoint plans and ``test-top-resume_*``
   * - SECDED on the fetch state and ID table (S1)
     - ``test-read``
   * - Order and rate of the read scheduler's commit and retry queues, read over two stages
     - ``test-read-fifo``
   * - One request per cycle for unbroken runs to one channel (R1), deferral and retry (R6)
     - ``test-tree-deep``, ``test-tree-basic``, ``formal-tree``
   * - Local mode and the end of the last tile (R2)
     - ``test-tree-local``, ``test-run-former``, ``test-top-runform-1tile``, ``test-top-runform-short-last``, ``test-top-runform-32tiles``, ``test-top-rf_tile_edges``, ``test-top-rf-perf-64b``
   * - Cost of a tile end (R8)
     - ``test-tree-local-rate``, ``test-top-rf_tile_ends`` (rate reported without a verdict)
   * - Run formation: input lengths, key types, stability, preempt and resume, faults, two passes
     - ``test-top-rf_*``, ``test-model-runform``
   * - Run-formation stops during the first tile, while a resume loads, and in a resumed job, each checkpoint compared, corrupt tile-boundary checkpoints, ``src_addr`` not aligned to four entries (S2)
     - ``test-top-rf_fill_stops``, ``test-top-rf_preempt_resumed``, ``test-top-rf_ckpt_bad``, ``test-top-rf_desc_align``
   * - Resumes with a good checkpoint that end between their check walk and their first chunk read, by a command, both commands, a read fault or a read without a response, alone or together, at several read and B latencies, for merges of 2, 3, 4 and 16 runs and a run formation
     - ``test-top-l8-resume_end_*``, ``test-top-resume_end_l12``, ``test-model-resume-end``, ``probe-resume-end``
   * - Started resumes stopped or failed with one burst of their own checkpoint refused, in an area apart from, equal to or across the loaded one, then a resume of the checkpoint that stands, for merges and run formations at ``LEVELS`` 8 and 12
     - ``test-top-resume_own_*``, ``test-top-l8-resume_own_*``, ``test-top-resume_part_chunk_l12``, ``test-top-l8-resume_part_chunk_l8``, ``test-model-resume-own``, ``test-model-resume-own-rf``, ``test-job``
   * - Run formations of 2, 16 and 62 entries at ``LEVELS`` 12 with the memory model of the targets, failed by ``DECERR`` on an early chunk or stopped by ``PREEMPT`` or ``ABORT`` after the first input AR, idle with checkpoint and records within 4,096 cycles of the last response, then resumed
     - ``test-top-rf_budget_*``, ``test-model-rf-budget``, ``probe-rf-budget``
   * - Read-port figures, presorted disjoint runs, few distinct keys
     - ``test-top-perf-64b``, ``test-top-perf-16b``, ``test-top-merge_disjoint``, ``test-top-merge_few_keys``
   * - Random merges of 200 and 64 runs with their window rates, runs drained alone against the limit derived from the stated round trip, all keys equal and presorted (F2, F3)
     - ``test-top-fcst_random_200``, ``_random_64``, ``_equal_64b``, ``_presorted_64b``
   * - Abort, preempt and reset with every read ID taken, during the fill and in steady state, each followed by a good resume or rerun, and ``SLVERR`` on one and two attempts of a burst issued with every ID taken
     - ``test-top-fcst_abort_fill``, ``_abort_steady``, ``_preempt_fill``, ``_preempt_steady``, ``_reset_fill``, ``_reset_steady``, ``_slverr_x1``, ``_slverr_x2``
   * - A parity error in a forecast tree node word (``FCST_PARITY``), then a good resume
     - ``test-top-fcst_node_parity``
   * - The payload pool at its admission limit, read from the run's own coverage file, and the same stimulus at 16 and 32 bytes
     - ``test-top-pool_limit_64b``, ``_16b``, ``_32b``, ``test-model-stress``
   * - All 128 read IDs in flight, an ID presented again in the cycle after its ``RLAST``, R beats of different IDs interleaved beat by beat, bursts completing out of order, every burst answered in the cycle after its AR
     - ``test-top-rd_ids_all_16b``, ``_64b``, ``test-top-rd_interleave_16b``, ``_64b``, ``test-top-rd_fast_reuse_16b``, ``_64b``
   * - ``SLVERR`` on a middle beat of middle chunk bursts, once and twice, two chunks of one run among them, under interleaving and out-of-order completion
     - ``test-top-rd_retry_mid_16b``, ``_64b``
   * - Bank spread for 16-byte entries (R11)
     - ``test-staging``, ``test-top-perf-16b``
   * - Merge rate and first output write (R7)
     - ``test-top-perf-64b``, ``test-top-perf-16b``, ``test-tree-rate``
   * - Abort and preempt at 20 points drawn over a 4,096-run job, each stop resumed by the next job (R3)
     - ``test-top-ckpt_points_a``, ``_b``, ``_c``, ``_d``
   * - Abort during the initial fill, preempt and ``DECERR`` while a resume loads its checkpoint, an abort during a checkpoint write (ignored), abort at the final output burst, resume of a resumed job (R3, R9)
     - ``test-top-ckpt_edges``
   * - A merge preempted mid-job with an abort during its checkpoint write (ignored), the same merge submitted again and aborted at its final output burst, then a resume
     - ``test-top-ckpt_merge_stops``
   * - A run formation preempted in tile 1 with an abort during its checkpoint write (ignored), then resumed, and a second run formation aborted in tile 1
     - ``test-top-rf_stop_edges``, ``test-model-rf-stops``
   * - Resume from a checkpoint that the model wrote, checked by the testbench first
     - ``test-top-ckpt_model_start``
   * - Resume from model checkpoints with nothing committed, half way and with only the final burst left, and three checkpoints that fail their check (R3, R9)
     - ``test-top-resume_fill``, ``_mid``, ``_final``, ``_ckpt_bad``
   * - A corrupt checkpoint (each checked header field, a count above its run length, counts past ``num_runs``), and ``in_count``, ``in_sum`` and ``out_sum`` that fail the job-end check (R9, S4)
     - ``test-top-ckpt_bad``
   * - A chunk corrupted under ``OKAY`` and counted before a preempt, a resume that fails its checksum, then a good resume (S4)
     - ``test-top-ckpt_corrupt_chunk``
   * - Three ``SLVERR`` on the last burst of run 4095 with reads and writes outstanding, then resume (R4, R5, S5)
     - ``test-top-ckpt_slverr_4095``, with the checkpoint budget measured
   * - Preempt with 128 output bursts of 16-byte entries whose held B responses then return together (R12, S5)
     - ``test-top-ckpt_budget_preempt``, with the checkpoint budget measured
   * - Read faults, an unsorted entry, a B error and a bad run-table entry in resumed jobs name unit, run and entry offset (R4)
     - ``test-top-ckpt_codes_resumed``
   * - A resumed job whose final output B never comes (``WR_TIMEOUT``), a resume that times out on the stale burst, a reset with memory kept and a good resume, with the checkpoint budget measured from the time-out (R4, S3, S5)
     - ``test-top-ckpt_wr_timeout``
   * - ``CKPT_INFO`` before each doorbell, throughout a checkpoint load (``LOADING``) and once the next job runs (``WRITTEN`` cleared), and a resume descriptor that fails ``DESC_BAD``
     - ``test-top-ckpt_info``
   * - An uncorrectable commit-queue word (``CKPT_ECC``, cleared checkpoint), an uncorrectable fetch-state word (``STATE_ECC``) and a leaf table parity error (``TREE_TABLE``) in resumed jobs, then a good resume (S1, S4)
     - ``test-top-ckpt_unit_faults``
   * - A parity error in a stored tree entry of cell 2 (``TREE_PARITY``) in a resumed job, then a good resume
     - ``test-top-ckpt_tree_parity``
   * - An output line out of order (``OUT_ORDER``), a checked line with a lowered entry count (``COUNT``, cleared checkpoint), a double-bit key slot error (``KEY_ECC``) and a double-bit last-key word (``ORDER_ECC``) in resumed jobs, then a good resume
     - ``test-top-ckpt_codes_out``
   * - An uncorrectable group assembly buffer word (``RF_ECC``) in a run-formation job and in the resume of a job preempted in tile 1, each record naming the absolute tile and the entry offset, then a good resume
     - ``test-top-rf_gab_ecc2``, ``test-top-rf_gab_ecc2_resumed``
   * - Reset during a checkpoint write and an access taken at the first edge at which the ports accept
     - ``test-top-ckpt_reset_write``
   * - A double-bit error in a staging slot mid-job and another in the resumed job, then a good resume
     - ``test-top-ckpt_pay_ecc``
   * - Double-bit flips in the committed-count and arrived-count tables while a job is stopped, and a resume of the invalid checkpoint
     - ``test-top-ckpt_table_ecc``
   * - Run formation (R2, R8)
     - ``test-run-former``, ``test-top-runform-1tile``, ``test-top-runform-short-last``, ``test-top-runform-32tiles``
   * - SECDED on the run former's group assembly buffer and payload tag table, ``RF_ECC`` records
     - ``test-run-former``
   * - Run-formation source aligned to four entries (``DESC_BAD``)
     - ``test-job``
   * - Tile-boundary totals of a run-formation job (exact boundary, equal input and output sums)
     - ``test-job`` (a resumed job on ``ibs_job_runform`` alone), and the ``ibs_job_runform`` checker in every top-level run-formation case
   * - Run-formation preempt and resume from a tile boundary (S2)
     - ``test-top-rf_preempt_mid``, ``test-top-rf_preempt_boundary``, ``test-top-rf_slverr_x3``, ``test-top-rf_stage_ecc2``, ``test-ckpt`` (tile-boundary image) and ``test-job`` (tile counts judged at resume)
   * - ``PAY_ECC``, ``KEY_ECC``, ``FREE_ECC``, ``FCST_PARITY``, ``TREE_PARITY`` and ``TREE_TABLE`` planted in the middle of a merge of 64- and of 16-byte entries, then the same merge again on the block without a reset
     - ``test-top-err_<code>_64b``, ``_16b`` (``make test-top-errors``), ``test-model-errors``

Reference model
---------------

The reference model is a Python transaction-level model of the block in
``dv/model/``. It is written from the interface specification alone and runs
whole jobs: it reads descriptors from the submission ring, checks them, reads
the run table and the runs, normalizes every key, merges on (normalized key,
run index) and produces the output bytes, the completion and error records,
the ring indices and the counter values that you can expect after the last
job. It needs only ``python3`` and NumPy.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``keynorm.py``
     - Column descriptors and the normalized key
   * - ``crc64.py``
     - CRC-64/XZ and the entry checksum
   * - ``model.py``
     - Descriptor and run-table checks, merge, faults, records, checkpoint image
   * - ``image.py``
     - ``mem.hex`` and ``expect.hex`` reading and writing
   * - ``gen_cases.py``
     - Case generator with fixed seeds
   * - ``gen_keynorm.py``
     - Key normalizer vectors
   * - ``cross_check.py``
     - Independent NumPy implementation that checks the case files
   * - ``selftest.py``, ``check_cases.py``
     - Self-checks and the ``test-model`` flow

The model has build options in ``model.Options``. Run-formation jobs
complete with status failed, unit 1 and code ``UNSUPPORTED`` while
``unsupported_runform`` is set, and resume jobs likewise while
``unsupported_resume`` is set. Both are clear by default, because this
build has both job types, and the committed cases are generated with the
defaults.

The option ``ckpt_manager``, set by default, makes a failed merge job write
its checkpoint (its area in the write mask, record flag [0]).

With the options cleared the model runs both job types. A run-formation job
sorts every tile of 8,192 input entries on (normalized key, input position),
writes the tiles as one stream from ``out_addr`` and then writes the formed run
table. A resume job loads the checkpoint, checks it and continues the original
job from its committed counts. A failed merge job then puts its checkpoint
area in the write mask without comparing it, because its counts depend on
timing, and sets flag [0] of its records.

A checkpoint is built by ``merge_checkpoint()`` or ``runform_checkpoint()``
from the uninterrupted job and a stop point, which must be one of
``stop_points()``: a whole number of 256-byte output bursts, short of the last
burst. The arrived count of a run depends on timing in hardware, so the caller
picks it from ``arrived_choices()``, which lists every chunk boundary from the
committed count up to the run length, and the run length itself. A
run-formation checkpoint falls back to the last finished tile.

Where the interface specification is silent, the model takes the readings
below. Each is also given in the case notes.

.. list-table::
   :header-rows: 1

   * - Question
     - Reading in the model
   * - Where run t of a run-formation job is placed
     - At ``out_addr + t x 8,192 x entry size``, so the runs form one stream and the final burst is the only short one
   * - When the formed run table is written
     - After the last output entry, as ``ceil(N / 8,192)`` entries of 16 bytes (base, length, reserved 0). Bytes past the last entry are not written.
   * - Run-formation completion record
     - ``out_count`` and ``in_count`` are N, and both sums cover the N entries. The run table is not counted.
   * - ``num_entries`` of 0
     - No range is checked. The job completes good without writing output or a run table.
   * - Committed and arrived counts of a run-formation checkpoint
     - Tile t below ``tiles_done`` has both counts equal to its length, and every later tile has 0. ``out_count`` and ``in_count`` are ``tiles_done x 8,192``, and the last pair is the last entry of tile ``tiles_done - 1``.
   * - Further load checks
     - The magic, flag [0] and the descriptor copy (opcode merge or run formation, passing the descriptor check) are checked first, then the committed sum. A run-formation checkpoint must also hold exactly its finished tiles. Every failure gives ``CKPT_BAD``.
   * - Check order in a resume
     - Header checks, then the run-table entries (``RUN_BAD``), then the bounds against the run lengths (``CKPT_BAD``). A count past ``num_runs`` must be 0.
   * - Records of a resume
     - ``tag`` and ``opcode`` come from the resume descriptor and every other field equals that of the uninterrupted job
   * - Records of a resume that fails its load check
     - Status failed, unit 1, ``CKPT_BAD``, counts and sums 0 and flag [1] set
   * - Resume whose totals differ at job end
     - The job fails with ``COUNT`` or ``CHECKSUM`` and writes a checkpoint with the descriptor copy, the magic, flag [0] and every count, sum and pair cleared
   * - Resume whose continued job meets a read fault or an unsorted run
     - The record names the fault's unit, code, run and entry offset with the resume's tag and opcode, sets flag [0], and its totals and output are not compared

Running it
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Command
     - Effect
   * - ``make cases``
     - Regenerates the committed cases in ``dv/tests/cases/`` and the key normalizer vectors
   * - ``make cases-large``
     - Writes the performance cases to ``build/cases/``, about 80 MB
   * - ``make cases-future``
     - Writes the run-formation and resume cases to ``build/cases-future/``, about 70 MB
   * - ``make test-model``
     - Runs the self-checks, regenerates every case into ``build/model/``, compares it with the committed files and cross-checks every case with NumPy, the future cases included

You can regenerate one case with ``python3 dv/model/gen_cases.py --only
<name>``. After you change the model or a case, you must run ``make cases``
and commit the result, because ``test-model`` fails when a committed file
differs from a fresh run.

Independent check
~~~~~~~~~~~~~~~~~

``cross_check.py`` reads only the case files. For every merge job that reads
run data it decodes each key column with NumPy (integers through little-endian
views, floats as ``float64`` with -0.0 folded into +0.0 and a separate NaN key,
byte strings as big-endian integers, descending by negation or bit inversion,
and a null-rank key), sorts stably with ``np.lexsort`` on (columns, run,
position) and compares the result with the output bytes in ``expect.hex``. For
a good job it also checks the record counts and sums against its own bitwise
CRC. It does not use the model's key encoder. The self-checks plant four
encoder faults (descending NaN, sign bit, -0.0 and null rank) and confirm that
the cross-check reports each one.

For a run-formation job it sorts every tile of 8,192 input entries with one
stable ``np.argsort`` per decoded key, least significant first, and compares
the output stream and the run table. For a resume it takes the descriptor copy
from the loaded checkpoint, checks that the committed counts are the first
``out_count`` entries of its own order, that the checkpoint totals match its
own CRC over the committed and arrived entries and that ``mem.hex`` already
holds the committed entries. It then compares the rest of the stream and the
record totals with those of the uninterrupted job. A run-formation or resume
job that fails on input it finds consistent is reported.

The self-checks also resume three small merge jobs from every burst boundary
with the least, the most and random legal arrived counts, resume a fourth job
with every legal combination, and compare the result with the uninterrupted
job byte for byte and field for field. They check that six broken checkpoints
give ``CKPT_BAD``, that a commit moved between runs fails the end-of-job check,
and that a run-formation job of 21,384 entries resumes correctly from inside
tile 0, from the tile-1 boundary and from inside tile 1.

Future cases
~~~~~~~~~~~~

``make cases-future`` writes the cases below. They are not in
``dv/tests/cases/`` because this build completes their jobs with
``UNSUPPORTED``. The four resume cases run in ``make test`` as
``test-top-resume_*`` all the same. A resume case leaves memory as the aborted job left it: the
checkpoint at the original job's ``ckpt_addr`` and the committed output at its
``out_addr``.

.. list-table::
   :header-rows: 1

   * - Case
     - Contents
   * - ``runform_1tile``
     - One full tile of 64-byte entries (R2)
   * - ``runform_32tiles``
     - 32 full tiles of 16-byte entries, with ``measure_rate 0.85`` (R2, R8)
   * - ``runform_short_last``
     - Two full tiles and one of 777 entries, then a job of 5 entries (R2)
   * - ``resume_fill``, ``resume_mid``, ``resume_final``
     - A merge of 64 runs aborted with nothing committed, half way, and with only the final burst left (R3, R9)
   * - ``resume_ckpt_bad``
     - Three checkpoints that fail their check, then a good resume
   * - ``runform_preempt_resume``
     - A 32-tile job preempted after five tiles and 3,000 entries of the sixth, resumed from the tile-5 boundary

Case format
~~~~~~~~~~~

A case is a directory with three files. Addresses are 12 hex digits and
64-byte aligned. A 64-byte line is printed as the 512-bit little-endian number,
most significant digit first, so byte 0 is the last two digits.

.. list-table::
   :header-rows: 1

   * - File
     - Line format
     - Meaning
   * - ``mem.hex``
     - ``<addr> <data>``
     - Initial memory. Lines not listed read as zero.
   * - ``expect.hex``
     - ``<addr> <data> <match> <write>``
     - Memory after the last job. ``match`` and ``write`` are byte masks (bit i is byte i). Bytes in ``match`` must equal ``data``, bytes in ``write`` may be written, and a byte outside every ``write`` mask must never be written.
   * - ``job.txt``
     - ``<key> <value>...``
     - Ring setup, expected ring indices, memory-model settings, faults and checks. Lines starting with ``#`` are comments.

``job.txt`` holds the keys below. Addresses are hex and every other number is
decimal.

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``sq_base``, ``sq_size``, ``cq_base``, ``cq_size``, ``eq_base``, ``eq_size``
     - Ring base addresses and log2 sizes
   * - ``timeout``
     - Value for ``TIMEOUT``, or ``default``
   * - ``num_desc``
     - Descriptors placed in SQ slots 0 to ``num_desc - 1``
   * - ``expect_sq_head``, ``expect_cq_tail``, ``expect_eq_tail``
     - Ring indices after the last completion
   * - ``max_cycles``
     - Watchdog for the whole case
   * - ``rd_latency``, ``rd_gap_pct``, ``rd_interleave``, ``ar_ready_pct``, ``aw_ready_pct``, ``w_ready_pct``, ``b_latency``
     - Memory-model settings
   * - ``rd_slverr <addr> <attempts>``
     - The read burst at ``addr`` answers ``SLVERR`` on its last beat for that many attempts
   * - ``rd_slverr_beat <addr> <beat>``
     - Moves the ``SLVERR`` of the burst at ``addr`` to beat ``beat`` (0 is the first), so it can fall on a middle beat
   * - ``rd_latency_jitter <cycles>``
     - Adds a random 0 to ``cycles`` to each read burst's latency, so bursts complete out of order
   * - ``expect_rd_ids_peak <n>``, ``expect_rd_reuse_next <n>``, ``expect_rd_interleaved <n>``, ``expect_rd_out_of_order <n>``
     - Least count over the case, as counted at the read port: read IDs in flight at once, AR handshakes on an ID in the cycle after its ``RLAST``, R beats of one ID taken while another burst has taken some beats and not its ``RLAST``, and ``RLAST`` handshakes of a burst while an older AR still awaits its ``RLAST``. The four counts are printed as ``MEASURE`` lines.
   * - ``rd_decerr <addr>``, ``rd_noresp <addr>``
     - The read burst at ``addr`` answers ``DECERR``, or its first attempt never answers
   * - ``wr_bresp <addr> <resp>``, ``wr_nob <addr>``
     - The write burst at ``addr`` gets that B response, or no B response
   * - ``expect_counter <reg> <value>``
     - Counter value read after the last completion
   * - ``measure_rate <min>``
     - Rate target. A case whose first job is a merge is judged over the steady-state window and also prints the whole-output rate. Any other case is judged over the whole output and also prints the window rate. Both are defined under Performance targets in the interface specification.
   * - ``measure_first_write <max>``
     - Cycles from the doorbell write to the first output AW handshake
   * - ``report_rate``
     - Prints the output rate as ``measure_rate`` does, without a verdict
   * - ``measure_tail_rate <entries> <limit> <floor>``
     - Rate over the last ``entries`` output entries, from the W handshake before them to the last one, printed beside the stated ``limit``. The case fails below ``floor``.
   * - ``report_window_rate``
     - Prints the steady-state window rate and the whole-output rate of a merge, without a verdict
   * - ``fcst_busy_ar <addr> <min>``
     - At the first AR handshake of the burst at ``addr``, at least ``min`` read bursts must await their ``RLAST``
   * - ``stop <abort|preempt> <out|aw|ar> <value>``
     - Writes ``CTRL`` with ``ENABLE`` and the command once that many output W beats have been seen (``out``, decimal) or once an AW or AR handshake names the address (``aw``, ``ar``, hex). Several lines fire one after another in file order.
   * - ``stage_ecc2 <addr>``
     - Two bits flip in the staged payload of the read burst at ``addr``
   * - ``late_window <lo> <hi> <record>``
     - Every beat of a burst that answers after its time-out (``rd_late``) must be taken after the first AR handshake into ``lo`` to ``hi`` (the next job's run data) and before the AW handshake at ``record`` (the next job's completion record). Those beats are added to the expected ``RD_STRAY``.
   * - ``check_write_ids <changes>``
     - Follow the write IDs at the ports, as described under Write IDs below. The current ID must change exactly ``changes`` times over the case.
   * - ``notes <text>``
     - What the case covers and which fields are not compared

Every case places the submission ring at ``0x10000``, the completion ring at
``0x20000`` and the error ring at ``0x30000``. Job n has its run table at
``0x100_0000 + n x 0x1_0000``, its runs at ``0x1_0000_0000 + n x 0x100_0000``,
its output at ``0x2_0000_0000 + n x 0x100_0000`` and its checkpoint area at
``0x3_0000_0000 + n x 0x10_0000``, so every job also exercises address bits
above 32. The slots past the end of a run's last chunk hold random bytes,
which must not reach the output or the checksums.

What is compared
~~~~~~~~~~~~~~~~

Every completion and error record byte is compared except ``cycles``. A good
job's output is compared byte for byte, and the bytes past its last entry must
not be written. For a failed job, the output area is in the write mask but not
compared, because the bursts written before the fault depend on timing. The
record counts and sums of a failed job are compared only where the
specification fixes them.

.. list-table::
   :header-rows: 1

   * - Outcome
     - ``out_count``, ``out_sum``
     - ``in_count``, ``in_sum``
   * - Good
     - all entries
     - all entries
   * - ``DESC_BAD``, ``UNSUPPORTED``, ``CKPT_BAD``
     - 0
     - 0
   * - ``RUN_BAD``
     - 0
     - not compared
   * - Read fault, ``IN_ORDER``
     - not compared
     - not compared
   * - ``WR_RESP`` or ``WR_TIMEOUT`` on the last output burst
     - entries of the earlier bursts
     - all entries
   * - ``WR_RESP`` on an earlier output burst
     - not compared
     - all entries

The case notes say which fields were left out. Counters are compared where the
model knows them exactly: every ECC, parity and error counter, ``JOBS_DONE``,
``JOBS_FAILED``, and ``OUT_ENTRIES_LO`` when no merge job failed after moving
data. ``OUT_ORDER`` is left out after an ``IN_ORDER`` fault, and the stray
counters are left out when a response never arrives.

Cases
~~~~~

The committed cases are in ``dv/tests/cases/``. The large cases are written
by ``make cases-large``.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``merge_1run``, ``merge_2runs``, ``merge_7runs``
     - One, two and seven runs, with equal keys across runs, read gaps and interleaving
     - Good
   * - ``merge_4096runs``
     - 4,096 short runs of 16-byte entries, including empty and one-entry runs
     - Good
   * - ``runs_len0_len1``
     - Runs of zero and one entry, a job whose runs are all empty, a single one-entry run
     - Three good jobs
   * - ``all_equal_4096``
     - Every key equal across 4,096 runs, with run and position in the payload
     - Good, output in run order
   * - ``types_16b``, ``types_32b``, ``types_64b``
     - Every column type, order and null mode, with NaN, -0.0 and +0.0 in ascending and descending float columns
     - Good
   * - ``two_jobs``
     - Two merge descriptors back to back
     - Two good jobs
   * - ``bad_desc``
     - One descriptor of every ``DESC_BAD`` kind, then a good merge
     - ``DESC_BAD`` for each, then good
   * - ``bad_run_entry``
     - Four jobs, each with one bad run-table entry, then a good merge
     - ``RUN_BAD`` naming the run, no output written
   * - ``unsorted_run``
     - Entry 13 of run 5 below entry 12
     - ``IN_ORDER``, run 5, offset 13
   * - ``slverr_last_4095_x1``, ``_x2``
     - ``SLVERR`` on the last beat of the last burst of run 4095, once or twice
     - Good, ``RD_RETRY`` 1 or 2
   * - ``slverr_last_4095_x3``
     - The same burst answers ``SLVERR`` three times
     - ``RD_SLVERR``, run 4095, offset 8
   * - ``decerr_run``
     - ``DECERR`` on chunk 2 of run 17
     - ``RD_DECERR``, run 17, offset 8
   * - ``ctrl_read_faults``
     - ``SLVERR`` twice on the first run-table burst of job 0, ``DECERR`` on the second run-table burst of job 1
     - Job 0 good, job 1 ``RD_DECERR`` with run 0 and offset 0
   * - ``rd_noresp``
     - Chunk 1 of run 9 never answers, ``TIMEOUT`` 20,000, then a second job
     - ``RD_TIMEOUT``, run 9, offset 4, then good
   * - ``wr_bresp_err``
     - ``SLVERR`` on output burst 3 of job 0, ``DECERR`` on the last burst of job 1, job 2 clean
     - ``WR_RESP`` twice, then good
   * - ``wr_nob``
     - The last output burst gets no B response, ``TIMEOUT`` 20,000
     - ``WR_TIMEOUT``
   * - ``unsupported_resume``
     - A resume of a checkpoint area that holds only zeros, then a merge
     - ``CKPT_BAD`` with record flag [1], then good
   * - ``eq_full``
     - Two bad descriptors with an error ring that holds one record, then a merge
     - Second error record dropped, ``ERR_DROPPED`` 1
   * - ``perf_4096x64b``
     - 4,096 runs of 62 random 8-byte keys, 64-byte entries, 253,952 entries, so that the middle 80% of the output holds over 200,000 entries
     - Good, at least 0.99 entries per cycle, first write within 24,000 cycles
   * - ``perf_4096x16b``
     - The same with 16-byte entries
     - Good, at least 0.99 entries per cycle

Key normalizer vectors
~~~~~~~~~~~~~~~~~~~~~~

``dv/tests/cases/keynorm/vectors.txt`` holds one vector per line:
``<esz> <num_cols> <col0> <col1> <col2> <col3> <entry> <key>``. ``esz`` is
the ``entry_size`` code, the columns are the u32 column descriptors in 8 hex
digits, ``entry`` is the 64-byte word in the line format above and ``key`` is
the 132-bit normalized key in 33 hex digits. The vectors sweep every type,
width, order and null mode over the special values of each type (zeros of both
signs, several NaN encodings, infinities, denormals, integer limits), then
columns that end at the last entry byte, 132-bit keys of four columns and
2,500 random layouts. Only valid column layouts are used.

Top-level testbench
-------------------

The top-level testbench ``tb_top`` in ``dv/tb/`` runs one case directory
against ``ibs_top`` under Verilator. It was written from the interface
specification and the port list of ``ibs_top``, without reference to the unit
RTL. It contains the parts below.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``tb_pkg.sv``
     - Sparse memory of 64-byte lines, write record, memory-model settings, fault table and run statistics
   * - ``tb_axi_rd_sub.sv``
     - AXI4 read subordinate model
   * - ``tb_axi_wr_sub.sv``
     - AXI4 write subordinate model
   * - ``tb_axil_drv.sv``
     - AXI4-Lite manager driver tasks
   * - ``tb_top.sv``
     - Harness: case loading, reset sequences, CSR programming, completion wait and checks
   * - ``make_smoke_cases.py``
     - Writes the hand-built ``tb_smoke_*`` cases from the specification alone
   * - ``dv/checkers/ibs_axi_chk.sv``, ``ibs_axil_chk.sv``
     - Protocol checkers, bound to ``ibs_top``

Running a case
~~~~~~~~~~~~~~

Every directory in ``dv/tests/cases/`` that holds a ``job.txt`` gets its own
target ``test-top-<case>``. The bench is built once into ``build/tb/`` and
shared by every target, so ``make -j`` runs the cases in parallel. The build
log is ``build/results/build-top.log``. If the build fails, every top-level
test fails with a pointer to that log.

.. list-table::
   :header-rows: 1

   * - Target
     - Case
     - What it adds
   * - ``test-top-<case>``
     - ``dv/tests/cases/<case>``
     - The case as written
   * - ``test-top-perf-64b``
     - ``build/cases/perf_4096x64b``
     - Depends on ``cases-large``. Fails if the case directory is missing.
   * - ``test-top-perf-16b``
     - ``build/cases/perf_4096x16b``
     - As above
   * - ``test-top-reset-mid``
     - ``tb_smoke_merge1``
     - A reset in mid-traffic, then the case from scratch
   * - ``test-top-reset-first``
     - ``tb_smoke_merge1``
     - An AXI-Lite read and write in the first cycle after the initial reset
   * - ``test-top-resume_fill``, ``_mid``, ``_final``, ``_ckpt_bad``
     - ``build/cases-future/resume_*``
     - Depends on ``cases-future``. The resume cases of the model, run as written.

You can run the binary by hand as well:

.. code-block:: sh

   make tb-build
   build/tb/tb_top +verilator+rand+reset+2 +verilator+seed+1 +case=dv/tests/cases/merge_1run

The plusargs are ``+case=<dir>`` (required), ``+reset_at=<cycles>``,
``+reset_first`` and ``+name=<label>``, which replaces the case name in the
``PASS``, ``FAIL`` and ``MEASURE`` lines. ``+verilator+rand+reset+2`` gives
every register and RAM a random initial value from the seed, because the
model is built with ``--x-initial unique``. The reset registers of
``ibs_reset_fanout`` start random too, so a unit can run from a random state
for up to two cycles before the first reset reaches it. The bench therefore
turns the assertions on only at the third falling clock edge of the first
reset. Each target uses a fixed seed.
Set ``TB_SEED`` to run the case targets with another seed, and ``TB_RTL_F`` to
build the bench against another file list, for example a stand-in top level.

Smoke cases
~~~~~~~~~~~

Three small cases are written by ``dv/tb/make_smoke_cases.py`` from the
specification alone, with their own CRC-64/XZ, so the bench can be checked
without the reference model. Run the script again after you change it and
commit the result.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``tb_smoke_desc_bad``
     - One descriptor with opcode 7
     - Error and completion record with status failed, unit 1, code ``DESC_BAD``, ``JOBS_FAILED`` 1
   * - ``tb_smoke_merge1``
     - One run of four 16-byte entries with an unsigned 8-byte key
     - Good, output equal to the run, first write measured
   * - ``tb_smoke_retry``
     - The same job with ``SLVERR`` twice on the only chunk, random READY, read gaps and interleaving
     - Good, ``RD_RETRY`` 2 and ``RD_SLVERR`` 2

Sequence
~~~~~~~~

The harness parses ``job.txt`` and fails on an unknown key, a missing
required key or a malformed number. It loads ``mem.hex`` into the memory
model and reads ``expect.hex``. Numbers in ``job.txt`` are read as described
in the case format, and a ``0x`` prefix is also accepted. It then runs these
steps, printing each one with its cycle number:

1. Hold ``rst_n`` low for 16 cycles and check that every VALID and READY
   output and ``irq`` are low.
2. Check ``ID`` and ``CONFIG``, program the three rings, read them back, and
   write ``TIMEOUT`` one 16-bit half at a time with ``WSTRB`` 4'b0011 and
   4'b1100 (for ``timeout default`` the reset value is checked instead).
3. Set ``IRQ_ENABLE`` to 7 and ``CTRL.ENABLE``, then write ``SQ_TAIL``. The
   doorbell cycle is the cycle in which both its AW and W handshakes are done.
4. Poll ``CQ_TAIL`` until it equals ``expect_cq_tail``. Between polls the
   harness waits up to 128 cycles and wakes early on ``irq``, which it
   services by reading ``IRQ_STATUS`` and writing the value back.
5. Wait for ``STATUS.BUSY`` to clear and for every write burst to be answered,
   then 256 more cycles.
6. Check ``SQ_HEAD``, ``CQ_TAIL``, ``EQ_TAIL`` and every ``expect_counter``.
   Check that ``irq`` matches ``IRQ_STATUS`` and falls once the status is
   cleared, and that at least one interrupt was seen when a completion was
   expected.
7. Compare every ``match`` byte of ``expect.hex`` with memory and check that
   no byte outside the ``write`` masks was written, even with its old value.
8. Print the ``MEASURE`` lines and ``PASS <case>``.

Any failed check prints an ``ERROR`` line with its cycle and makes the run end
with ``FAIL <case>: <count> errors``. The watchdog restarts after loading,
at the doorbell and before the final checks, and fails the run when one of
these phases takes more than ``max_cycles``. A failed concurrent assertion
stops the simulation at once, and the make target then prints the ``FAIL``
line.

AXI-Lite writes rotate through three channel orders (AW and W together, AW
first, W first), so every register write sequence covers all of them. The
driver raises and samples its signals on the falling clock edge. Because
every block output is a register, a VALID and READY pair seen high there
completes on the next rising edge, and the driver needs no clocking block.

Memory models
~~~~~~~~~~~~~

The read and write models share one sparse memory in ``tb_pkg``. Both models
drop every burst and queued response while ``rst_n`` is low, because
``rst_n`` is also the ARESETn of the memory.

.. list-table::
   :header-rows: 1

   * - Setting
     - Default
     - Effect
   * - ``rd_latency``
     - 500
     - Cycles from the AR handshake to the earliest first beat
   * - ``rd_gap_pct``
     - 0
     - Chance in percent that no beat is offered in a cycle
   * - ``rd_interleave``
     - 0
     - 0 returns bursts whole in AR order, 1 picks a random ready burst for every beat
   * - ``rd_latency_jitter``
     - 0
     - Largest random number of cycles added to each burst's latency
   * - ``ar_ready_pct``, ``aw_ready_pct``, ``w_ready_pct``
     - 100
     - Chance in percent that the READY is high in a cycle
   * - ``b_latency``
     - 50
     - Cycles from the last W beat to the earliest B
   * - ``b_hold_output``
     - 0
     - 1 holds every output B response until a checkpoint plan issues its first command, then they return together

Once its latency has passed, a burst is answered at one beat per cycle while
``RREADY`` is high. The read model holds up to 128 bursts, one per ID, and
counts attempts per ``ARADDR``, so ``rd_slverr`` answers ``SLVERR`` on the
last beat (or the beat that ``rd_slverr_beat`` names) of the first n attempts
and ``rd_noresp`` withholds only the first attempt. With
``rd_latency_jitter`` each burst falls due at its own random time, so a later
AR can be answered first. A ``DECERR`` burst answers ``DECERR`` with zero data on every beat.
The write model pairs W beats with AW in order, also when W arrives first,
applies ``WSTRB``, records every written byte and answers B in completion
order, except that the B responses of one AWID stay in order behind a B held
by ``wr_late``. A ``wr_nob`` burst is written but never answered. Both models check
each request and report a violation as an error.

.. list-table::
   :header-rows: 1

   * - Request check
     - Rule
   * - Size and burst
     - ``AxSIZE`` 6, ``INCR``, ``AxCACHE`` 4'b0011, ``AxPROT`` 0
   * - Length and alignment
     - ``AxLEN`` at most 3, 64-byte aligned, no 4 KiB crossing
   * - IDs
     - No AR on an outstanding ID, ``AWID`` 0 to 3
   * - W
     - ``WLAST`` exactly on beat ``AWLEN``

The output statistics count W beats of ``AWID`` 0 bursts at their handshake
cycle. A rate counts those beats times the entries per beat of the first
descriptor, so a short final beat counts as full. The whole-output rate
divides this by the cycles from the first to the last of them, both counted.
The window rate takes beats ``n / 10 + 1`` to ``n - 1 - n / 10`` over the
cycles between the handshakes of beats ``n / 10`` and ``n - 1 - n / 10``.

Protocol checkers
~~~~~~~~~~~~~~~~~

``ibs_axi_chk`` and ``ibs_axil_chk`` are bound to every ``ibs_top`` and hold
concurrent assertions only. Rules that the bench drives (R, B and the
AXI-Lite requests) are checked as well, so a model fault cannot hide a design
fault.

.. list-table::
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``*_valid_low_in_reset``
     - ARVALID, AWVALID, WVALID, BVALID and RVALID are low in the cycle after every reset edge
   * - ``ready_low_in_reset``, ``irq_low_in_reset``
     - Every READY output and ``irq`` are low from the second reset cycle on
   * - ``*_stable``
     - A VALID stays high with a stable payload until its READY
   * - ``ar_id_free``
     - No AR names an ID whose ``RLAST`` has not been seen
   * - ``ar_format``, ``aw_format``, ``*_no_4k_cross``
     - The request checks above
   * - ``rd_outstanding_max``, ``wr_outstanding_max``
     - At most 128 reads in flight, and at most 128 write bursts per ``AWID``
   * - ``w_last_on_length``, ``aw_length_matches_w``
     - Each W burst, paired with its AW in order, has ``AWLEN + 1`` beats and ``WLAST`` on the last
   * - ``b_for_complete_burst``
     - A B only for an ``AWID`` with an AW and its last W beat done and not yet answered. A B after a reset is also accepted on an ``AWID`` that had bursts outstanding at the reset, up to their number, until the first AW on that ID after the reset.
   * - ``r_id_outstanding`` (in the read model)
     - An R beat only for an outstanding ID
   * - ``b_after_aw_and_w``, ``r_after_ar``
     - AXI-Lite responses follow their requests
   * - ``b_okay``, ``r_okay``
     - Every AXI-Lite access completes with ``OKAY``

Checkpoint plans
~~~~~~~~~~~~~~~~

A case whose ``job.txt`` has ``ckpt_attempts`` runs as a plan of jobs, one
after another. Job 0 is the merge in submission slot 0, or with
``ckpt_start`` a resume of a checkpoint that the model placed in memory. Every
later job is a resume that the testbench writes into the next slot (opcode 3,
tag ``0x300 + n``) and submits alone. It loads the last checkpoint written
and writes its own to the other of two areas, ``ckpt_addr`` of the merge and
``0x8_0000`` above it, so a resume never overwrites the checkpoint it loads.
When a job ends without writing a checkpoint, the next one loads the same
checkpoint again. A reset in the plan discards the rings, and the next job is
the original merge from a freshly loaded memory.

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``ckpt_attempts <n>``
     - Jobs in the plan. The last must complete good.
   * - ``ckpt_totals <out_count> <out_sum> <in_count> <in_sum>``
     - Totals of the uninterrupted job, sums in hex
   * - ``ckpt_start <addr>``
     - Job 0 resumes the checkpoint at ``addr``, which the testbench checks first
   * - ``ckpt_stop <job> <abort|preempt|both|reset> <trigger> <value>``
     - A command issued when the trigger below fires. A job can have several, taken in order.
   * - ``ckpt_expect <job> <status> <unit> <code> <run> <offset> <flags>``
     - Expected record fields
   * - ``ckpt_fresh <job>``
     - The job is the original merge again instead of a resume
   * - ``ckpt_scrub <job>``
     - Before the job's doorbell, fill the original output area with 0xA5 in the memory model without recording a write, so the final compare sees only what this job and later ones wrote
   * - ``ckpt_write_stop <job> <offset>``
     - No output AW of the job may reach ``out_addr + offset`` (a burst boundary), and the record's ``out_count`` times the entry size may not pass it
   * - ``ckpt_flip <job> <offset> <mask>``
     - XOR one byte of the checkpoint that the job loads, restored after the job
   * - ``ckpt_poke <job> <addr> <mask>``
     - XOR one byte of memory during the job, restored after it
   * - ``ckpt_arm <job> <fault> <addr> [<value>]``
     - A memory-model fault (``rd_slverr``, ``rd_decerr``, ``rd_noresp``, ``rd_corrupt``, ``wr_bresp``, ``wr_nob``, ``wr_late``) present only during the job, with the attempt count of its address restarted. ``load+<offset>`` names an address in the checkpoint being loaded.
   * - ``ckpt_budget <job>``
     - Measure the checkpoint budget of the job
   * - ``ckpt_pay_flip <job> <addr> <run> <index>``
     - 16 cycles after the burst at ``addr`` completes with ``OKAY``, flip two bits of the staging payload quarter that holds entry ``index`` of ``run``, at the bank and row that ``doc/staging.rst`` gives
   * - ``ckpt_table_flip <job> <committed|arrived> <run>``
     - Right after the job's first command, flip bits 3 and 17 of the run's lane word in that count table, at the path that ``doc/checkpoint.rst`` gives. The checkpoint must then carry flag [0] clear, ``CKPT_UNCORR`` must be nonzero, and the next resume loads that checkpoint. The bench compiles the flip only when ``rtl/ckpt/ibs_ckpt.sv`` exists, and a plan that needs it fails otherwise.
   * - ``ckpt_key_flip <job> <addr> <run> <index>``
     - As ``ckpt_pay_flip``, but bits 5 and 90 of the key slot codeword of the entry
   * - ``ckpt_order_flip <job> <run>``
     - At the job's start, flip bits 5 and 90 of the run's word in the integrity checker's last-key table
   * - ``ckpt_state_flip <job> <run>``
     - After the job's start, flip bits 3 and 77 of the run's fetch-state word right after the run load writes it
   * - ``ckpt_queue_flip <job> <n>``
     - Hold output B responses from the doorbell until n bursts await them, flip bits 150 and 151 of a commit-queue word still in the RAM (every word when the queue has no module of its own), then release them. The checkpoint must be written cleared.
   * - ``ckpt_tree_flip <job> <offset> <run>``
     - Once an output AW at ``out_addr + offset`` has been accepted, flip bit 0 of the first leaf arrival-table read on the item port of the leaf pair of ``run`` (an even run) for one cycle with ``keys.rd_en``. The plan's record names ``run`` and ``offset`` ``LEVELS``. The job fails its check when no such read comes before its record.
   * - ``ckpt_parity_flip <job> <offset> <run> <position>``
     - After the same trigger, flip the parity bit of the first entry of ``run`` with key slot position ``position`` that any bank of the cell 2 store takes, right after its write. The plan's record names ``run`` and ``position``. The job fails its check when no such entry is stored before its record.
   * - ``ckpt_count_flip <job> <offset>``
     - After the same trigger, lower by one the entry count of the next line without ``eos`` written into the integrity checker's FIFO, with W slowed as for ``ckpt_out_flip``. The job must end with ``COUNT`` and a cleared checkpoint.
   * - ``ckpt_out_flip <job> <line> <byte> <count>``
     - When output line ``line`` of the model's stream is written into the output assembler FIFO RAM (its data compared in bits 371 to 882), set ``count`` bytes from ``byte`` of its first entry to 0xFF. The case slows W, so the line waits in the FIFO RAM rather than its prefetch registers. The generator picks a line whose second entry has a key below all ones and puts that entry's run and offset into the plan's record. The job fails its check when the line never passes through the RAM.
   * - ``ckpt_out_ecc <job> <checked|write> <line> <bits>``
     - When output line ``line`` is written into the integrity checker's output FIFO (``checked``) or the write manager's data FIFO (``write``), flip one or two adjacent data bits of the word. At the planting path of ``doc/output.rst``, the bench takes the first word that changes to hold the line's data, checked at every falling edge, and flips data bits 100 and 101 of the line, which lie in one group. The data must sit in bits 106 to 617 of the data FIFO word. ``doc/output.rst`` does not give its position in the checked FIFO word, and the bench expects bit 371 as in the assembler FIFO word. A line found at another position is an error, and the flip is then placed there. Two bits must end the job with ``OUT_ECC`` naming the run and offset of the line's first entry, with no entry committed from the burst that holds the line. From the checked FIFO no output AW may reach that burst. From the data FIFO the line's beat must be sent, and it and every later output beat of the job must have ``WSTRB`` clear, with no output AW after it. One bit must be corrected and counted in ``OUT_CORR``. The job fails its check when the line never passes through the RAM.
   * - ``ckpt_offset_flip <job> <bits> <run> <offset>``
     - Once an output AW at ``out_addr + offset`` has been accepted, flip bit 3 (one bit) or bits 3 and 17 (two bits) of the run's word in the output assembler's count table, at the path that ``doc/output.rst`` gives. The flip waits while the write sampled at the falling edge is the run's own. The case gives every entry of the run the largest key, so the run leaves the tree after the flip. With two bits, no entry may be committed and no output AW issued from the burst that holds the run's first entry in the model's order. The job fails its check when the word is never flipped.
   * - ``ckpt_free_flip <job> <bits> <n>``
     - At the falling edge after the n-th write of the job into the free-line list, flip bit 2 (one bit) or bits 2 and 9 (two bits) of the word that this write stored, at the path that ``doc/staging.rst`` gives. The bench compiles the flip only with ``TB_POOL_FREE`` set, and a plan that needs it fails otherwise.
   * - ``ckpt_stop_reads <job> <n>``
     - At every stop of the job, at least ``n`` read bursts must await their ``RLAST``
   * - ``ckpt_info <job>``
     - Read ``CKPT_INFO`` before the doorbell (bits [1:0] equal the last record flags), throughout the checkpoint load of a resume (``LOADING`` alone) and after the first output AW (0)
   * - ``ckpt_reset_after <job>``
     - After the job's checks, reset the block with memory kept and program the rings again
   * - ``ckpt_lost <job> <ckpt|error|done>``
     - A write of the job is expected to fail. With ``ckpt`` at least one checkpoint burst must be issued, the record must carry flag [0] clear and an ``out_sum`` that is the checksum of the first ``out_count`` entries of the model's order, ``CKPT_INFO`` must read 0 once the job is idle, and the next resume loads the checkpoint before it. With ``error`` the error record is not compared and ``EQ_TAIL`` must not advance. With ``done`` the testbench waits for the completion record's AW and then for ``STATUS.BUSY`` to clear, ``CQ_TAIL`` must not advance, the record's W data is still checked, and the next job writes its record into the same slot.
   * - ``ckpt_counts <job> <out_count> <in_all>``
     - The record's ``out_count`` must equal the value, and its ``out_sum`` the checksum of that prefix of the model's order. With ``in_all`` 1 its ``in_count`` and ``in_sum`` must equal the totals of the whole job.
   * - ``rd_corrupt <addr> <byte>``
     - The first read of the burst at ``addr`` flips bit 0 of that byte and still answers ``OKAY``
   * - ``rf_gab_flip <tile> <group> <row> <slot>``
     - In the cycle of the chunk event of lane ``4 x group + row`` in either tile half, flip bits 5 and 77 of the group assembly buffer word of the entry in bank ``slot``. ``tile`` counts the lane's chunk events from the simulation start over every run-formation job, because the half in which a resume places its first tile is not specified. The case sets the tile and the entry ``16 x group + 4 x row + slot`` that the record must name.
   * - ``rf_gab_check <slot> <key>``
     - Before the ``rf_gab_flip`` flip, the word must hold the planned entry's normalized key (hex, from the model) in bits 0 to 131, and exactly ``slot + 1`` descriptors must have been fetched, so the flip lands in the job of that submission slot.

.. list-table::
   :header-rows: 1

   * - Trigger
     - Fires when
   * - ``cycles <n>``
     - n cycles have passed since the job's doorbell
   * - ``rd_beats <n>``
     - n R beats of the job have been accepted
   * - ``out_at <offset>``
     - An output AW at or past ``out_addr + offset`` has been accepted
   * - ``final_burst 0``
     - The AW of the final output burst has been accepted
   * - ``out_pending <n>``
     - n output bursts await their B response
   * - ``ckpt_load <n>``
     - n AR requests into the checkpoint being loaded have been accepted
   * - ``ckpt_write <n>``
     - n AW requests into the job's own checkpoint area have been accepted
   * - ``ids_full <n>``
     - n R beats of the job have been accepted and all 128 read IDs await their ``RLAST``

``wr_late <addr> <when>`` holds the B of the write burst at ``addr`` past the
job's ``TIMEOUT``. With ``when`` 0 it is released once the time-out has passed
and four AW requests into the job's checkpoint area have been accepted, which
is during the drain of the failed job. With ``when`` 1 it is released after
the first output AW of the next job. The late B must go out before the record
of the job it is released in, and ``WR_STRAY`` must then count it.

``order.txt`` lists every run length (``length <run> <length>``) and every
entry of the uninterrupted output in order (``entry <run> <index> <crc>
<key>``). A ``corrupt <run> <index> <crc>`` line gives the CRC of an entry as
its corrupted first read delivers it. ``cross_check.py`` compares the order,
the CRCs, the totals and any starting checkpoint with NumPy.

After each job the testbench checks the following.

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Record
     - Tag and opcode of the submitted descriptor, and status, unit, code, run, offset and flags as planned. A good job has the uninterrupted totals. A ``CKPT_BAD`` job has counts and sums 0.
   * - Error record
     - A failed job writes one, equal to its completion record except ``cycles``
   * - Registers
     - ``EQ_TAIL`` after each job, and ``CKPT_INFO`` bits [1:0] equal to record flags [1:0]. When a ``ckpt_load`` or ``ckpt_write`` trigger fires, ``CKPT_INFO.LOADING`` or ``WRITING`` is read and must be set.
   * - Checkpoint written
     - Flag [0] set exactly when the job wrote AW requests into its checkpoint area. The descriptor copy, magic, flags, reserved bytes and ``tiles_done`` 0. The committed counts equal the run counts of the first ``out_count`` entries of the uninterrupted order, so they sum to ``out_count``, and ``out_sum`` and the last pair follow from the same prefix. ``committed[r] <= arrived[r] <= length``, every arrived count is a chunk boundary or the run length, ``in_count`` is their sum and ``in_sum`` the CRC sum of the arrived entries. Counts past ``num_runs`` are 0, and the committed output is already in memory.
   * - Checkpoint after a failed job-end check or a planted commit-queue error
     - Descriptor copy, magic and flags 1 kept, every count, sum and the last pair 0
   * - Record against checkpoint
     - A stopped or failed job that wrote a checkpoint reports the same four totals in its record, except after a cleared checkpoint
   * - Nothing written
     - A ``CKPT_BAD`` job, or a resume that fails ``RUN_BAD``, issues no output AW and no checkpoint AW and reports counts and sums 0
   * - End of plan
     - ``CKPT_WRITTEN`` equals the checkpoints written since the last reset, the ring indices match, and memory holds the uninterrupted output with nothing outside the write masks written

The checkpoint budget is measured at the ports, from the last ``RLAST`` or
output B handshake to the B handshake of the job's completion record, and
compared with ``CKPT_CYCLES``. The target is 4,096 cycles, and the two
figures must agree within 8 cycles. The targets print ``MEASURE
<case>_ckpt_budget``. They also print ``PHASE`` lines with the cycles of the stop
command, the last ``RLAST``, the output B responses after the stop and the
AW, W and B handshakes of the checkpoint header, the committed and arrived
count bursts, the error record and the completion record, each counted from
the response the budget starts at. The plusarg ``+phase_bursts`` adds one
line per checkpoint and record burst.

Where the interface specification is silent, the plans take these readings.

.. list-table::
   :header-rows: 1

   * - Question
     - Reading in the testbench
   * - Record totals of a job stopped before its loaded checkpoint passed its check
     - Not compared. The job must write no checkpoint and set record flag [1].
   * - A reset during a checkpoint write
     - The half-written checkpoint is not resumed. The job runs again from the start.
   * - ``ABORT`` with ``ENABLE``
     - The testbench writes ``CTRL`` as 2 for an abort, 5 for a preempt and 6 for both, and sets ``ENABLE`` again before each doorbell
   * - ``CKPT_WRITTEN`` after a count-table error
     - Not compared, because a checkpoint with flag [0] clear may or may not count as written
   * - Descriptor copy in a checkpoint that a resume writes
     - The merge descriptor from the loaded checkpoint, because a resume descriptor would fail the next load check
   * - Checkpoint budget when an output B never comes
     - Measured from the time-out, the AW handshake of the withheld burst plus ``TIMEOUT``, because no response ends the wait. ``CKPT_CYCLES`` is held to the same figure within 8 cycles.
   * - Record flags of a resume descriptor that fails ``DESC_BAD``
     - 0, because the descriptor check comes before the job type is known. The next resume loads the same checkpoint.
   * - The next job after a B that never comes
     - The ID of the burst that never got its B is retired until reset, so a resume without a reset runs on the next ID
   * - Offset in a ``TREE_PARITY`` record
     - The key slot position of the entry (entry offset modulo 8), as ``doc/tree.rst`` gives it

Job sequences
~~~~~~~~~~~~~

A case whose ``job.txt`` has ``seq_jobs`` rings the doorbell at planned
times instead of once. The jobs are the descriptors in slots 0 to
``seq_jobs - 1``. A job with its own ``seq_doorbell`` line gets a doorbell
that covers it and every later job without one, so several descriptors can
stand behind one doorbell. Job 0 always gets a doorbell. The testbench follows
each doorbell's last job to the B handshake of its completion record and
checks every record, the output and the counters against ``expect.hex`` at the
end, as for any case. The rings must hold every job without wrapping. The
cases are written by ``dv/model/gen_seq_cases.py``.

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``seq_jobs <n>``
     - Jobs in the sequence, equal to ``num_desc``
   * - ``seq_doorbell <job> <gap>``
     - The doorbell write that takes ``SQ_TAIL`` past the job is accepted ``gap`` cycles after the B handshake of the previous job's completion record, or later when the writes before it take longer. The log gives the gap as run.
   * - ``seq_timeout <job> <value>``
     - Writes ``TIMEOUT`` after the previous record and before the job's doorbell
   * - ``seq_rd_timeout <job> <addr>``
     - The read burst at ``addr`` must time out between ``TIMEOUT`` and ``TIMEOUT + 20`` cycles after its AR handshake, the bound of the read scheduler page for control reads, with ``TIMEOUT`` as written before the job's doorbell. From the AR handshake the testbench reads ``RD_TIMEOUT`` back to back until it steps. The step must not be seen before ``TIMEOUT`` cycles, and a read that still saw the old count must not have been accepted later than ``TIMEOUT + 28`` cycles, which allows 8 cycles for the report to reach the counter. The result is printed as ``MEASURE <case>_rd_timeout_job<job>``.
   * - ``seq_budget <job>``
     - After the job's completion record, ``STATUS`` is read back to back until ``BUSY`` clears. The time from the last ``RLAST`` or B handshake before the first AW into the job's checkpoint area to that read must be at most 4,096 cycles, and so must ``CKPT_CYCLES``. The job must be the last of its doorbell and must write its checkpoint. The result is printed as ``MEASURE <case>_idle_budget``.
   * - ``rd_stray_every <n>``
     - From the setup to the end of the last job, the read model sends a one-beat R burst with ``RLAST`` on an ID that is not outstanding in about one of ``n`` cycles, only between bursts. ``ARREADY`` is held low while such a beat waits, so the ID cannot become outstanding under it. Every stray taken is added to the expected ``RD_STRAY``.

When the descriptor read itself fails, the model writes a record with tag 0,
opcode 0, status failed, unit 2 and the read fault's code, with zero counts
and no checkpoint, as the interface specification gives it.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
   * - ``doorbell_sweep``
     - Reads answered 20 cycles after AR and B 10 cycles after the last W. A merge of 4 runs of 8 entries of 16 bytes on one unsigned 8-byte key, then 151 more of the same runs, whose doorbells come 4,000 to 4,150 cycles after the previous completion record, around the end of the table sweeps after a flush at ``LEVELS`` 12
   * - ``doorbell_strays``
     - 64 such merges with random gaps of 0 to 4,500 cycles and a stray R beat in about one of 8 cycles
   * - ``desc_timeout_reset_300``, ``desc_timeout_reset_1500``
     - ``TIMEOUT`` of 300 or 1,500 written after reset, and the first descriptor read never answered. The job must end with ``RD_TIMEOUT``, tag 0 and opcode 0 within the bound, and ``STATUS.BUSY`` must clear.
   * - ``desc_timeout_stale``
     - A good merge with ``TIMEOUT`` 1,000, then ``TIMEOUT`` 2,000 and a second descriptor read that is never answered. Its time-out must come no earlier than 2,000 cycles after its AR handshake.
   * - ``budget_table_decerr``, ``budget_chunk_decerr``
     - Reads answered 500 cycles after AR and B 500 cycles after the last W. Two merges of 8 runs behind one doorbell. The first completes good, and the second gets ``DECERR`` on its run-table read or on the first chunk of run 0. The second must be idle with its checkpoint written within 4,096 cycles of the last response.

Write IDs
~~~~~~~~~

With ``check_write_ids`` the testbench follows the write IDs from the AW and
B handshakes alone. It pairs each B with the oldest burst of its ID that the
memory model answers, and it takes an ID as retired once its oldest open
burst is older than ``TIMEOUT`` plus 68 cycles (the 4 cycles of detection in
the interface specification and a margin for W beats that trail their AW). An
ID stays retired until every burst issued on it has been answered, and a
withheld B never is, so its ID stays retired until reset. The following must
hold:

- After reset the current ID is 0.
- No AW uses a retired ID.
- The ID changes only once the current one is retired or past its time-out,
  and then to the lowest ID that is not.
- After every job of a plan, and at the end of a case, ``WR_TIMEOUT`` equals
  the IDs retired since reset and ``WR_STRAY`` the B responses on a retired ID
  or on an ID with no open burst.

The follower counts one time-out per retired ID, because the interface
specification gives up the other bursts of the ID with the first one rather
than timing each out. It cannot see the cycle in which the block detects a
time-out, so within the 68-cycle margin an AW is accepted on the old ID or on
the next one.

``ckpt_wr_timeout``, ``ckpt_wr_late_drain``, ``ckpt_wr_late_next`` and
``ckpt_wr_late_mid`` use it, and so do ``wr_nob``, ``wr_bresp_err`` and
``two_jobs`` (with the port reset targets). The drain writes and the next
resume of the time-out cases must go out on ID 1, and after the reset in
``ckpt_wr_timeout`` on ID 0 again. A B error retires no ID.

``ckpt_wr_late_mid`` holds the B of an output burst a third of the way into
the job. The memory model answers every later burst of that ID behind it, so
the job stalls on the held B until the time-out. Once the late B is released
in the drain, it and every B behind it must be dropped and counted in
``WR_STRAY``, which the write ID follower counts. The checkpoint must commit
nothing from the held burst on. In a run of ``test-top-ckpt_wr_late_mid`` the
job committed 464 entries, exactly up to the held burst, and ``WR_STRAY`` read
128 (the late B and the 127 bursts that ID 0 had issued behind it).

Read-port rules and timed stops
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The keys below time a command from an event at the read port, check which
reads a job may issue and change the memory model from one job to the next.
``dv/tb/tb_job_rules.svh`` holds them, and ``dv/model/gen_job_fault_cases.py``
writes the cases that use them (``make cases-job-faults``).

.. list-table::
   :header-rows: 1

   * - Key
     - Meaning
   * - ``check_reads 1``
     - In a plan, no AR may be accepted from the first record AW of a job until the next doorbell, and the testbench waits 300 cycles after each record to see one. A job whose record must carry flag [1] may read nothing but its descriptor slot, the checkpoint it loads and the run table. In any other job, no chunk read may be presented 1 or more cycles after ``job.stop`` rises.
   * - ``check_stop_traffic 1``
     - In a plan, this rule of ``check_reads`` also holds for every other AR, because ``ARVALID`` comes from a flop and only an AR loaded before the stop can appear in the first cycle of ``job.stop``. No AW may be accepted from the completion record AW of a job until the next doorbell. After each stopped job the testbench prints the cycles from the ``CTRL`` write to ``job.stop`` and the ARs accepted after it.
   * - ``check_resume_flags 1``
     - In a plan, the record of every resume that is stopped or fails must carry flag [0] or flag [1], unless its own descriptor failed ``DESC_BAD``. ``CKPT_INFO.STANDS``, read once the block is idle and before the next doorbell, must equal record flag [1].
   * - ``ckpt_flags_alt <job> <flags>``
     - The record may carry these flags instead of the planned ones, and is then judged as if they were planned
   * - ``ckpt_chunk_read <job>``
     - The job must issue at least one chunk read, which shows that a sweep of stops reaches past the job's first chunk read
   * - ``forbid_ar <job> <lo> <hi>``
     - Outside a plan, no AR in ``lo`` to ``hi`` (hex, ``hi`` excluded) between the descriptor AR of the job in that submission order and the next descriptor AR
   * - ``scrub_before <job> <addr> <bytes>``
     - Outside a plan, fill the lines at ``addr`` with 0x5A at the job's descriptor AR without recording a write, so the final compare needs the job to write them again
   * - ``wr_bresp_jobs <addr> <resp> <jobs>``
     - As ``wr_bresp``, but only until that many completion records have been accepted

.. list-table::
   :header-rows: 1

   * - Trigger
     - Fires when
   * - ``desc_ar <n>``
     - n cycles have passed since the AR handshake of the job's descriptor
   * - ``table_ar <n>``
     - n cycles have passed since the AR handshake of the job's first run-table read
   * - ``table_rlast <n>``
     - n cycles have passed since the ``RLAST`` of the job's first run-table read
   * - ``data_ars <n>``
     - n AR requests of the job outside its descriptor slot, the loaded checkpoint and the run table have been accepted
   * - ``data_ar <n>``
     - n cycles have passed since the AR handshake of the job's first read outside its descriptor slot, the loaded checkpoint and the run table

With ``desc_ar``, ``table_ar``, ``table_rlast`` and ``data_ar`` the testbench raises AW and W of the
``CTRL`` write together, and the handshake must come exactly n cycles after
the event. Otherwise the job fails its check.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and expected outcome
   * - ``resume_desc_abort``, ``resume_desc_preempt``
     - A merge of 6 runs is preempted at its first chunk reads. Reads answer 20 cycles after AR and B responses 10 cycles after the last W. Twenty resumes of its checkpoint take the command 1 to 20 cycles after their descriptor AR. Each must end with flag [1] and ``CKPT_INFO.STANDS``, and the last resume must give the uninterrupted output.
   * - ``resume_run_bad_8``, ``resume_run_bad_12``
     - A merge of 8 or 12 runs is preempted, and two resumes find a nonzero reserved word in run-table entry 1. Each must fail with ``RUN_BAD``, run 1 and flag [1], issue no chunk read and read nothing after its records.
   * - ``resume_walk_abort``, ``resume_walk_preempt``
     - A merge of 8 runs with one key throughout is preempted at its first chunk read. Reads answer 21 to 42 cycles after AR and B responses 25 cycles after the last W. Nine resumes take the command 4 to 12 cycles after the last R beat of their run-table walk. A resume stopped before its walk passed carries flag [1] and reads no run data, one that started carries flag [0] and presents no chunk read after ``job.stop``, and none reads after its records.
   * - ``resume_start_abort_4``, ``resume_start_preempt_4``
     - A merge of 4 runs of 130 entries of 16 bytes in total, with an unsigned 4-byte and a 2-byte key column, is preempted once its first 4 chunk reads are accepted. Reads answer 20 cycles after AR with one beat per cycle, and B responses come 10 cycles after the last W. The run table fits one beat, so its ``RLAST`` comes 20 cycles after its AR. Eighty-six resumes of the latest checkpoint follow, each stopped by ``ABORT`` (``_abort_``) or ``PREEMPT`` (``_preempt_``) one cycle later than the one before: 15 to 20 cycles after the AR of the run-table walk, then 1 to 80 cycles after its ``RLAST``. A resume stopped before its walk has passed must carry flag [1] and read no run data. Every later one must carry flag [0] or flag [1], with ``CKPT_INFO.STANDS`` equal to flag [1] (``check_resume_flags``), and must present no chunk read after ``job.stop``. When flag [0] is set, the next resume loads the checkpoint that the job wrote. The last stopped resume must have issued a chunk read (``ckpt_chunk_read``), and the last resume must give the uninterrupted output. The ``check_stop_traffic`` rules are not applied, because ``job.stop`` does not rise for a resume that ends without ``job.start``. In ``make test-top-resume_start_abort_4`` and ``make test-top-l8-resume_start_abort_4`` a command 16 or more cycles after the ``RLAST`` finds the job started, and the first chunk AR comes 64 cycles after the ``RLAST``.
   * - ``resume_start_abort_3``, ``resume_start_preempt_3``
     - As ``resume_start_abort_4``, with a merge of 3 runs of 130 entries in total, preempted once its first 3 chunk reads are accepted. In ``make test-top-resume_start_abort_3`` and ``make test-top-l8-resume_start_abort_3`` the job is started for a command 15 or more cycles after the ``RLAST``, and the first chunk AR comes 63 cycles after it.
   * - ``resume_chunk_early_a``, ``resume_chunk_early_b``, ``resume_chunk_late``
     - A merge of 200 runs of 8 to 24 entries of 16 bytes is preempted once a fifth of its output is written. Reads answer 20 to 40 cycles after AR, ``ARREADY`` is high 80% of the time and B responses come 10 cycles after the last W. Each resume loads the latest checkpoint, passes its check and takes ``ABORT`` and ``PREEMPT`` in turn, 1 to 20 (``_a``) or 21 to 40 (``_b``) cycles after the AR handshake of its first chunk read, or 50 to 350 cycles after it and once its output reaches 50, 65 and 80% of the stream (``_late``). Each must end aborted or preempted with flag [0] and a checkpoint that holds a prefix of the model's order, with the record totals equal to the checkpoint's. The ``check_stop_traffic`` rules apply, and the last resume must give the uninterrupted output.
   * - ``rf_table_slverr``
     - A run formation of 2 x 8,192 + 50 entries of 32 bytes whose run-table burst answers ``SLVERR`` must fail with unit 6, ``WR_RESP``, run 0, offset 0 and flag [0], and write a checkpoint with ``tiles_done`` 3. Its resume must read nothing from the input region, write the whole run table again and complete good.
   * - ``wr_fault_offsets``
     - A merge of 16 runs of 32-byte entries meets ``SLVERR``, ``DECERR`` and a B held past ``TIMEOUT`` (``wr_late``) on one output burst each, in turn. A withheld B (``wr_nob``) would not do for a burst before the last, because the memory model answers the later bursts of the ID without it, so the time-out falls on the final burst. Each job must end with ``WR_RESP`` or ``WR_TIMEOUT`` and the run and entry offset of the failed burst's first entry (``burst_first_entry()`` of the model).
   * - ``rf_table_decerr``
     - As ``rf_table_slverr``, with the run-table burst answered ``DECERR``.
   * - ``wr_fault_ckpt``
     - A merge of 16 runs of 32-byte entries is preempted four times, and the checkpoint write fails in three of them: the B of the header answers ``SLVERR`` in the original merge, and in two resumes the B of the first committed-count burst answers ``DECERR`` and the B of the last arrived-count burst is held past ``TIMEOUT`` (``TIMEOUT`` 6,000) and released in the next job. Each of these records must be preempted with unit 1, run 0, offset 0 and flag [0] clear (``ckpt_lost``). The merge's record carries no flag, and each resume's record carries flag [1] with ``CKPT_INFO.STANDS``, because a resume writes the other area and the checkpoint it loaded still stands. The next resume loads the checkpoint before it. ``WR_ERR`` must read 2, ``WR_TIMEOUT`` and ``WR_STRAY`` 1, ``JOBS_DONE`` 1, ``JOBS_FAILED`` 4 and ``CKPT_WRITTEN`` 1.
   * - ``wr_fault_records``
     - The same merge shape with another seed. Two output bursts that begin with entry 0 of a run other than run 0 answer ``SLVERR`` and ``DECERR``, and the final burst, which holds 6 entries, answers ``DECERR``. Each job must fail with ``WR_RESP``, the run and offset that the model gives and an ``out_count`` of exactly the entries before the burst (``ckpt_counts``), and after the final burst ``in_count`` and ``in_sum`` of the whole job. The error record of the first job answers ``SLVERR``, so ``EQ_TAIL`` must not advance while its completion record carries every field. Two good resumes then lose their completion record, on ``DECERR`` and on a B held past ``TIMEOUT`` and released in the next job, so ``CQ_TAIL`` must stay, and a third resume writes its record into that slot. ``WR_ERR`` must read 5, ``WR_TIMEOUT`` and ``WR_STRAY`` 1, ``JOBS_DONE`` 3 and ``JOBS_FAILED`` 3.

The resume cases of this table also run on a second build of the testbench
at ``LEVELS`` 8, the layout build, which ``make tb-build-l8`` writes to
``build/tb-l8``. ``make test-top-l8-<case>`` runs the case there once for
each memory-model seed of ``TB_L8_SEEDS`` (1, 2 and 3) and passes only when
every run passes.

``make test-model-job-faults`` writes these cases again into the build folder,
compares them with the committed files and cross-checks them with NumPy.

Resumes that end near their start
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A resume with a good checkpoint can end between the end of its check walk
and its first chunk read in many ways: a command, a read fault, a read
without a response, or a command and a fault close together. Whatever ends
it, the loaded checkpoint is untouched, so the record must name a checkpoint
that stands. The cases of ``dv/model/gen_resume_end_cases.py`` hold every
such record to this rule.

* The record carries flag [0] (the job wrote its own checkpoint) or flag [1]
  (the loaded checkpoint still stands).
* ``CKPT_INFO.STANDS``, read once the block is idle, equals flag [1].
* The checkpoint that stands (the new one with flag [0], the loaded one with
  flag [1]) resumes to the model's uninterrupted output. The next resume of
  the plan loads it, and a good resume at the end of the plan, and in the
  fault cases after each group of faults, gives the whole output.

Each merge case is a checkpoint plan in which a merge of 16-byte entries is
preempted at its first chunk read, so its checkpoint commits nothing. Every
later job resumes the checkpoint that stands and meets one step of a sweep.
The keys below extend the plan and the read-port rules.

.. list-table::
   :header-rows: 1

   * - Key or trigger
     - Meaning
   * - ``ckpt_stop <job> both <trigger> <value>``
     - Write ``ABORT`` and ``PREEMPT`` in one ``CTRL`` write, which the block takes as an abort
   * - ``walk_rlast <n>`` (trigger)
     - n cycles have passed since the first ``OKAY`` ``RLAST`` of the run-table burst that holds the table's last entry, which ends the check walk of a resume. The ``CTRL`` write is timed exactly, as for ``table_rlast``.
   * - ``ckpt_expect_alt <job> <status> <unit> <code> <run> <offset> <flags>``
     - A record the job may write instead of the one of ``ckpt_expect``. The record must match one of them in every field. The generator plans the failed outcome where there is one, so ``expect.hex`` leaves room for its error record, and the testbench lowers the final ``EQ_TAIL`` when a stopped alternative is taken.
   * - ``rewalk_fault <job> <rd_decerr|rd_slverr|rd_noresp> <addr> <value>``
     - Once the check walk has passed (``walk_rlast``), the next read of the burst at ``addr`` is answered ``DECERR``, ``SLVERR`` for ``value`` attempts, or not at all. This reaches the run-table read that a resume issues after its start, which reads the same bursts as the walk.

A job stopped before its start carries flag [1] and one stopped after it
flag [0]. The specification does not fix the cycle of the start, so a
command timed from ``walk_rlast`` may give either record, while one timed
from ``data_ar`` must give flag [0]. A read fault before the walk has passed
must fail the job with flag [1], and one after it with flag [0] and a
checkpoint that holds the loaded counts. Every planned fault record names
run 0 and offset 0, as the interface specification gives for a control read
and for chunk 0 of run 0. ``check_reads`` holds in every case.

The first cycle at which a ``CTRL`` write finds the resume started is a
fixed distance after ``walk_rlast``. It depends on the number of runs and
not on the read or B latency, at ``LEVELS`` 8 and 12 alike.

.. list-table::
   :header-rows: 1

   * - Runs of the merge
     - First ``walk_rlast`` distance that gives flag [0]
   * - 2
     - 14
   * - 3
     - 15
   * - 4
     - 16
   * - 16
     - 28

These distances come from ``make probe-resume-end`` and
``make test-top-resume_end_l12``, and the committed sweeps are centred on
them.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and expected outcome
   * - ``resume_end_cmd_2``
     - A merge of 2 runs, reads answered 5 cycles after AR and B 1 cycle after the last W. Resumes take ``PREEMPT`` 1 to 24 and both commands 8 to 20 cycles after ``walk_rlast``, and ``ABORT`` 1 to 3 cycles after the first chunk AR (``data_ar``).
   * - ``resume_end_cmd_3``
     - A merge of 3 runs, reads answered after 57 cycles and B after 60. ``ABORT`` 6 to 26 and ``PREEMPT`` 30 to 140 in steps of 10 cycles after ``walk_rlast``, and both commands 1 to 3 cycles after ``data_ar``.
   * - ``resume_end_cmd_4``
     - A merge of 4 runs, reads after 20 cycles and B after 10. ``PREEMPT`` 1 to 40, ``ABORT`` and both commands 10 to 22 cycles after ``walk_rlast``, and ``PREEMPT`` 1 to 4 cycles after ``data_ar``.
   * - ``resume_end_cmd_16``
     - A merge of 16 runs, reads after 200 cycles and B after 10. ``PREEMPT`` and ``ABORT`` 20 to 36, both commands 24 to 32 and ``PREEMPT`` 40 to 440 in steps of 40 cycles after ``walk_rlast``, which spans the start and the run-table read after it, and ``ABORT`` 1 to 3 cycles after ``data_ar``.
   * - ``resume_end_faults_4``
     - A merge of 4 runs, reads after 20 cycles, B after 10 and ``TIMEOUT`` 680. On the run-table burst during the check walk: ``DECERR`` alone and with ``PREEMPT`` 1 to 8 cycles after its ``RLAST``, one ``SLVERR`` with ``ABORT`` and two with both commands 12 to 20 cycles after ``walk_rlast``, three ``SLVERR`` and no response. On the run-table read after the start: ``DECERR`` alone and with ``PREEMPT`` 14 to 58 in steps of 2, two ``SLVERR`` with ``ABORT`` 16 to 112 in steps of 8 cycles after ``walk_rlast``, three ``SLVERR`` and no response. On chunk 0 of run 0: ``DECERR`` alone and with both commands 24 to 37 cycles after ``data_ar``, two ``SLVERR`` with ``PREEMPT`` 1 to 49 in steps of 4, and no response. Faults during the walk must end the job with unit 2, code ``RD_DECERR``, ``RD_SLVERR`` or ``RD_TIMEOUT`` and flag [1], later faults with the same codes and flag [0], and a command that comes first with its own record.
   * - ``resume_end_faults_16``
     - The steps of ``resume_end_faults_4`` for a merge of 16 runs, reads after 57 cycles, B after 60 and ``TIMEOUT`` 828, with the sweeps centred on distance 28
   * - ``resume_end_l12``
     - A merge of 4 runs, reads after 20 cycles, B after 10 and ``TIMEOUT`` 680. ``PREEMPT`` 12 to 20 and both commands 14 to 18 cycles after ``walk_rlast``, ``DECERR`` on the walk with ``ABORT`` 2 to 5 cycles after its ``RLAST``, ``DECERR`` on the run-table read after the start, no response on chunk 0 of run 0 and ``ABORT`` 1 and 2 cycles after ``data_ar``. This case also runs at ``LEVELS`` 12.
   * - ``resume_end_rf``
     - A run formation of 400 entries, reads after 20 cycles and B after 10, is preempted once it has started. 54 resumes of its checkpoint take ``PREEMPT``, then ``ABORT``, then ``PREEMPT`` again 98 to 115 cycles after their doorbell, which rings 600 cycles after the last record, so the table sweeps have ended. The case uses the soak format, whose ``CTRL`` write is not timed exactly. A write to ``TIMEOUT`` before the first ``ABORT`` step and before every step of the third pass turns the AXI-Lite channel order, so the writes land at every distance from 98 to 116 except 111 and 114, among them 106 (flag [1]) and 107 (the first that gives flag [0]).

``make test-top-l8-resume_end_<case>`` runs a case once on the ``LEVELS`` 8
bench, and ``make test-top-resume_end_l12`` runs ``resume_end_l12`` on the
``LEVELS`` 12 bench. ``make test-model-resume-end`` writes the cases again,
compares them with the committed files and cross-checks the merges with
NumPy. The times below were measured one target at a time with the benches
already built, on a machine of 8 cores shared with other simulations and
builds, so the wall times are up to about twice the CPU times.

.. list-table::
   :header-rows: 1

   * - Make target
     - Jobs
     - Wall seconds
     - CPU seconds
   * - ``test-model-resume-end``
     - none
     - 1.9
     - 0.8
   * - ``test-top-l8-resume_end_cmd_2``
     - 42
     - 10.3
     - 3.7
   * - ``test-top-l8-resume_end_cmd_3``
     - 38
     - 10.3
     - 5.1
   * - ``test-top-l8-resume_end_cmd_4``
     - 72
     - 13.3
     - 6.9
   * - ``test-top-l8-resume_end_cmd_16``
     - 59
     - 20.9
     - 11.5
   * - ``test-top-l8-resume_end_faults_4``
     - 101
     - 11.9
     - 11.9
   * - ``test-top-l8-resume_end_faults_16``
     - 152
     - 25.1
     - 25.0
   * - ``test-top-l8-resume_end_l12``
     - 24
     - 5.0
     - 2.7
   * - ``test-top-l8-resume_end_rf``
     - 56
     - 15.4
     - 8.0
   * - ``test-top-resume_end_l12``
     - 24
     - 116.3
     - 47.7
   * - The ten targets together
     - 568
     - 230.4
     - 123.3

The whole probe
^^^^^^^^^^^^^^^

``make probe-resume-end`` writes a larger sweep of the same steps into
``build/resume-end-probe`` and runs it on the ``LEVELS`` 8 bench,
``PROBE_JOBS`` cases at a time (2 by default). It is not part of
``make test``. It holds 176 cases with 21,876 merge jobs and 1,136
run-formation jobs, and a good resume follows every step.

.. list-table::
   :header-rows: 1

   * - Sweep
     - Steps
   * - Commands, for merges of 2, 3, 4 and 16 runs at read latencies of 5, 20, 57 and 200 cycles and B latencies of 1, 10 and 60 cycles
     - ``PREEMPT``, ``ABORT`` and both commands at every ``walk_rlast`` distance from 1 to 40, ``PREEMPT`` with B after 10 cycles on to twice the read latency plus 40, and each command 1 to 6 cycles after ``data_ar``
   * - Faults, for the same merges and read latencies, B after 10 cycles and ``TIMEOUT`` at four times the read latency plus 600
     - On the check walk: ``DECERR`` alone and with ``PREEMPT`` or both 1 to 12 cycles after its ``RLAST``, one ``SLVERR`` with ``PREEMPT`` at ``walk_rlast`` 1 to the read latency plus 40, two with ``ABORT`` at 1 to 40, three ``SLVERR`` and no response. On the run-table read after the start: ``DECERR`` alone and with ``PREEMPT`` at ``walk_rlast`` 1 to the read latency plus 40, two ``SLVERR`` with ``ABORT`` at 1 to three times the read latency plus 60, one with ``PREEMPT`` at ``data_ar`` 1 to 7, three ``SLVERR`` and no response. On chunk 0 of run 0: ``DECERR`` alone and with ``PREEMPT`` or both at ``data_ar`` 1 to 12, two ``SLVERR`` with ``ABORT`` at 1 to twice the read latency plus 10, and no response.
   * - The job's own checkpoint, for the same merges and read latencies
     - ``SLVERR`` on the B of the header of the checkpoint that a started resume writes, with ``PREEMPT`` at the 8 ``walk_rlast`` distances from the first that gives flag [0] and ``ABORT`` at ``data_ar`` 1 to 4
   * - Run formation of 400 entries at read latencies of 5, 20, 57 and 200 cycles, B after 10 cycles
     - ``PREEMPT`` and ``ABORT`` at 140 doorbell distances from twice the read latency plus 20, with the limit of ``resume-end-rf-timing``

In a run of ``make probe-resume-end PROBE_JOBS=7`` on commit ``3f686c9``
(9 minutes) every case passed, so every record named a checkpoint that
stands, the 16 cases with steps of the job's own checkpoint included. The
figures that follow come from an earlier run of the probe on older RTL,
which this run did not measure again. In it each command sweep gave flag [1]
below the distance in the table above and flag [0] from it on, at every read
and B latency. A ``DECERR`` on the check walk lost to a command written
1 to 3 cycles after its ``RLAST`` and won from 4 cycles on. A ``DECERR`` on
the run-table read after the start won over a ``PREEMPT`` from 10 cycles
after the start plus the read latency for merges of 2 to 4 runs. Within 1 to
12 cycles of ``data_ar`` a command always came before a ``DECERR`` on the
first chunk, so the fault cases reach that race further on. The fault wins
from ``data_ar`` 32 at a read latency of 20 cycles and from 69 at 57
(``make test-top-l8-resume_end_faults_4`` and ``_faults_16``).

In the steps of the job's own checkpoint, the started resume writes the
other area, apart from the loaded one, so its record must carry flag [1] with
``ckpt_lost``, as the next section sets out.

Resumes whose own checkpoint write fails
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A resume that has started writes the counts it reached to its own area at
``ckpt_addr`` when it is stopped or meets a fatal fault. When a B of that
write is refused and the own area shares no byte with the loaded area at
``src_addr``, the loaded checkpoint still stands. The record must then carry
flag [1] with flag [0] clear, ``CKPT_INFO.STANDS`` must be set, and the
totals are those the job reached. An own area that equals or overlaps the
loaded one counts as the loaded area, so its record carries neither flag.
``started_resume_flags()`` in ``dv/model/model.py`` gives this rule, and
``dv/model/gen_resume_own_cases.py`` writes the cases (``make
cases-resume-own``).

The testbench writes each resume's ``ckpt_addr`` as the other of its two
areas and judges checkpoint AWs there only. These cases move the own area
with ``ckpt_poke`` lines on the resume's submission slot, so the refused
write falls outside that judgement and the record and ``CKPT_INFO`` carry
the verdict. ``WR_ERR`` must equal the number of refused bursts, which
shows that each refused burst was issued. Every merge has 8 runs and 303
entries of 32 bytes with one 8-byte key column. Reads answer 20 to 40
cycles after AR (40 to 60 in the ``_totals_`` and ``_part_chunk_`` cases),
and B responses 12 cycles after the last W. Commands are written at an
exact ``data_ar`` distance, and ``check_stop_traffic`` holds.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus and expected outcome
   * - ``resume_own_abort``, ``resume_own_preempt``
     - The merge is preempted once its 8 first chunk reads are accepted. Five resumes of its checkpoint write their own area 0x9_0000 above it and take ``ABORT`` or ``PREEMPT`` 10 to 90 cycles after their first chunk AR, with the B of the burst at offset 0x000, 0x100, 0x400, 0x700 or 0x800 of their own area answered ``DECERR`` or ``SLVERR``. Each must carry flag [1] alone, and a last resume of the same checkpoint gives the uninterrupted output and record.
   * - ``resume_own_fault``
     - As above, with resumes ended by ``DECERR`` or three ``SLVERR`` on chunk 0 of runs 3, 5 and 7. Each must fail with the read fault of the model and flag [1] alone.
   * - ``resume_own_same``
     - Resumes write their own area at the loaded address, 0x100 above it and 0x100 below it, and meet ``ABORT``, ``PREEMPT`` or a chunk ``DECERR`` with one refused burst. Each must carry neither flag with ``CKPT_INFO`` 0, and the merge runs again from its start after each. A fourth resume into an area apart from the loaded one must carry flag [1].
   * - ``resume_own_totals_l8``, ``resume_own_totals_l12``
     - The model writes the loaded checkpoint with about half the output committed and every entry counted on input. Resumes into areas far away and right against the loaded one on either side are stopped 5 to 25 cycles after their first chunk AR, before any chunk returns, or meet a read fault on the chunk that opens the rest of a run whose committed count ends on a chunk boundary. One burst of the header, the committed counts or the arrived counts is refused. Each record must carry flag [1] alone and exactly the loaded totals (``ckpt_counts``), and the loaded area must keep its image without a byte written.
   * - ``resume_own_edge_l8``, ``resume_own_edge_l12``
     - Own areas that share the last or the first 256-byte line with the loaded area must carry neither flag, and the area right above it must carry flag [1].
   * - ``resume_part_chunk_l8``, ``resume_part_chunk_l12``
     - The model's checkpoint as in ``_totals_``. Two resumes meet ``DECERR`` or three ``SLVERR`` on the chunk that holds both the seed entry and the next entry of a run, and write their checkpoint. The record must name the run and the first entry of the failed chunk.

The ``_l8`` cases hold area sizes or images of ``LEVELS`` 8 and run only on
the ``LEVELS`` 8 bench, and the ``_l12`` cases only on the ``LEVELS`` 12
bench. The other cases run on both. ``make test-model-resume-own`` writes
the cases again into the build folder, compares them with the committed
files and cross-checks them with NumPy, except ``resume_own_totals_l8`` and
``resume_part_chunk_l8``, whose starting checkpoint ``cross_check.py`` cannot
read at ``LEVELS`` 8.

Own checkpoint of a run-formation resume
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/gen_resume_own_rf_cases.py`` writes four cases in the soak format
for a resume that has started and whose own checkpoint write fails. In each
case a run formation of 400 entries of 16 bytes, with reads after 20 cycles
and B responses after 10, is preempted once it has started and writes its
checkpoint to area A. Every resume then loads A and writes its own checkpoint
to area B (``ckpt_addr + 0x8_0000``), and the doorbell waits for the table
sweeps. The last resume of A must form the whole tile.

.. list-table::
   :header-rows: 1

   * - Case
     - Resumes before the last
   * - ``resume_own_rf_stop``
     - Three resumes stopped 20 cycles after their first input read, by ``PREEMPT``, ``ABORT`` and ``PREEMPT``, with the B of checkpoint burst B + 0x700 answered ``SLVERR``, of the header burst ``DECERR`` and of the first arrived-count burst ``DECERR``
   * - ``resume_own_rf_table``
     - Two resumes whose run-table burst is answered ``SLVERR``, so that each fails with unit 6 and ``WR_RESP``, with the B of checkpoint burst B + 0x300 answered ``DECERR`` and of the header burst ``SLVERR``
   * - ``resume_own_rf_stop_l12``, ``resume_own_rf_table_l12``
     - The same steps at ``LEVELS`` 12, with the first arrived-count burst at B + 0x4100

Each of these resumes must end with record flags 2 (``soak_expect_flags``)
and ``CKPT_INFO.STANDS`` set, with totals at least those of A and at most
those of the job, and A must still hold the image that its record announced
when the next resume loads it. The first job must end with flag [0]. You run
the ``LEVELS`` 8 cases with ``make test-top-l8-resume_own_rf_stop`` and
``make test-top-l8-resume_own_rf_table``, and the ``LEVELS`` 12 cases with
``make test-top-resume_own_rf_stop_l12`` and
``make test-top-resume_own_rf_table_l12``. ``make test-model-resume-own-rf``
writes the cases again and compares them with the committed files.

Random soak
~~~~~~~~~~~

The soak runs a drawn sequence of jobs through the top-level bench with every
bound checker on. ``dv/model/gen_soak_cases.py`` draws the case from a seed
and a ``LEVELS`` value, and the model gives every expected output, record
total and fault record. The sequence holds 6 to 10 jobs at ``LEVELS`` 8 and
3 to 5 at ``LEVELS`` 12, each a merge of 1 to 8 runs of up to 40 entries or
a run formation of up to 500 entries, with 16-, 32- or 64-byte entries and
one of four key layouts. Each job is submitted 2 to 4 times, interleaved with
the others in a random order. The testbench submits the original descriptor
while the job has no checkpoint and otherwise a resume of the checkpoint that
the last record named. A fresh job writes its checkpoint to ``ckpt_addr``
(area A). A resume writes its own at a 256-byte step of area A or of area B
(``ckpt_addr + 0x8_0000``), as drawn against the area it loads.

Each case draws its memory timing once and each attempt its own events.

.. list-table::
   :header-rows: 1

   * - Draw
     - Values
   * - Read latency and jitter
     - 1 to 500 cycles after AR, plus up to 120, with or without interleaved R beats and idle R cycles
   * - B latency and jitter
     - 1 to 500 cycles after the last W, plus up to 100. B responses still leave in issue order.
   * - ``ARREADY``, ``AWREADY``, ``WREADY``
     - High in 40 to 100 percent of cycles
   * - Stray R beats
     - None, or one in about 2, 8, 64 or 512 cycles (``rd_stray_every``)
   * - Fixed timing
     - In 35 percent of the seeds, the drawn read and B latencies without jitter, idle R cycles, interleaving or stray beats, and ``ARREADY``, ``AWREADY`` and ``WREADY`` always high, so that a job shape starts at the same distance from its last control read in every attempt
   * - Doorbell gap
     - 0 to 30 cycles, within 120 cycles of the table sweep after a flush (``2**LEVELS + 8`` cycles), up to twice the sweep plus 500, or up to 8,000. After a stopped attempt, half of the gaps are drawn from the sweep plus 200 to twice the sweep plus 800 instead, so that ``CKPT_INFO`` can be read while the block is idle.
   * - Stop
     - ``ABORT`` or ``PREEMPT`` in 80 percent of the attempts that are not a job's last, placed as in the next table
   * - Memory fault
     - In 35 percent of the first attempts of a merge: ``DECERR`` or 1 to 3 ``SLVERR`` on the run-table read or a chunk read, or ``SLVERR`` or ``DECERR`` on an output burst. In 20 percent of the later attempts of a merge with data that are not its last: ``DECERR`` or 1 to 3 ``SLVERR`` on a chunk read, which a resume reaches only after its start and does not reach when the chunk lies in the committed prefix.
   * - Own checkpoint area
     - For every later attempt: in the other family at a random step or its base (50 percent), equal to the loaded area (25 percent), or at another step of the loaded area's family, so that it overlaps the loaded area without being equal to it (25 percent)
   * - Refused checkpoint burst
     - In 60 percent of the later attempts with a stop or a memory fault, and 10 percent of the first ones, the B of one burst of the attempt's own checkpoint (the header burst or a count burst) is answered ``SLVERR`` or ``DECERR``
   * - Descriptor read fault
     - In about 6 percent of the positions an extra attempt whose descriptor read gets ``DECERR`` or no answer, the latter with ``TIMEOUT`` 300 to 1,500 plus the largest B latency and 200 cycles, so that its records are not timed out
   * - ``TIMEOUT``
     - Rewritten between jobs in a quarter of the attempts and after every short one, to 5,000 to 0x10_0000

A stop is counted from the doorbell or from a read-port event of the
attempt. The check walk is the attempt's control reads: its descriptor, for
a resume the whole checkpoint image, and for a merge the run table once (one
beat for every four runs). Its last R beat is the beat that completes this
count. A resume passes its check and starts a few cycles after it. The first chunk AR is the first read outside the descriptor
ring, the run table and the loaded checkpoint. Later attempts are mostly
resumes, so they take more stops after the walk.

.. list-table::
   :header-rows: 1

   * - Counted from
     - First attempt
     - Later attempts
     - Distance in cycles
   * - Last R beat of the check walk
     - 35 %
     - 45 %
     - 1 to 30 or 1 to 60, each in half of the draws
   * - First chunk AR
     - 10 %
     - 10 %
     - 1 to 60
   * - Descriptor AR
     - 10 %
     - 10 %
     - 1 to 60
   * - Doorbell
     - 45 %
     - 35 %
     - During the descriptor and table reads (up to three read latencies and 60), around the end of the sweep, or anywhere in the job

The testbench writes ``CTRL`` with AW and W together, so the handshake
lands exactly the drawn distance after a read-port event, and the log gives
that distance. A stop is written only while the job's completion record has
not yet been answered, so a stop that comes late lands after the job and is
ignored. A stop whose event never comes, such as the first chunk AR of a
merge of empty runs, is not written. At the end the log counts the stops
that landed after the walk's last beat and before the first chunk AR, and
how many of them fell on a resume that read no chunk. The testbench judges
each record as follows.

.. list-table::
   :header-rows: 1

   * - Attempt
     - Accepted record
   * - Planned fault or descriptor read fault
     - Status, unit, code, run, offset and flags of the model (``run_slot()``), tag and opcode 0 for a failed descriptor read. A resume is held to the model's status, unit, code, run and offset only, takes its flags from the rows below, and may complete good instead when its fault is on a chunk.
   * - Planned stop
     - Good, or aborted or preempted with unit 1, run 0 and offset 0. Totals are 0 unless a checkpoint was written.
   * - Neither
     - Good
   * - Every record
     - Flags 0, 1 or 2, and flag [1] only on a resume
   * - Every resume that is not good and whose descriptor was read
     - Flag [0] or flag [1]
   * - Every attempt with a checkpoint burst not answered ``OKAY``
     - Flag [1] alone for a resume whose own area shares no byte with the loaded area, and no flag for a fresh job, for a resume whose own area is equal to or overlaps the loaded area, and for a failed end-of-job check
   * - Every good record
     - Totals of the uninterrupted job from the model, flags 0
   * - Every record with flag [0]
     - A checkpoint AW, every checkpoint burst answered ``OKAY``, and the checkpoint checked as under Checkpoint plans. A merge record carries the totals of its checkpoint. A run-formation checkpoint is checked by its header, which must hold no tile or the whole input, because it keeps the totals of the last tile boundary while the record counts every entry.
   * - Every record with flag [1]
     - No checkpoint AW and no chunk read, unless the own checkpoint write failed. Then the totals must lie between those of the loaded checkpoint and those of the job, and a merge's ``out_sum`` must be the checksum of the first ``out_count`` entries of the model's order.

The next attempt of a job resumes from the checkpoint that the record names:
the one the attempt wrote for flag [0], and the loaded one for flag [1]. A
record with neither flag sends the job back to its original descriptor.
The testbench keeps the image of each checkpoint when the record that
announces it arrives, and before every resume the loaded area must still hold
that image.

Once the block is idle after a record, ``CKPT_INFO`` [1:0] must equal the
record's flags, so ``STANDS`` must equal flag [1]. The interface
specification promises these bits only while the block is idle, so the check
is left out when the next doorbell is due before ``STATUS.BUSY`` clears, and
the log gives the number of checks, of checks with flag [1] and of skips. The
read-port rules of ``check_reads`` are judged before each doorbell without
the 300-cycle wait. A job whose fatal fault wrote a checkpoint must leave
``CKPT_CYCLES`` at most 4,096 when ``AWREADY`` and ``WREADY`` are always
high, as in the memory model of the target. The register is read once
``STATUS.BUSY`` has cleared, because the job engine writes the count a few
cycles after the completion record's B. At the end, every job must have
completed good in its last attempt, the ring indices, ``JOBS_DONE``,
``JOBS_FAILED``, ``CKPT_WRITTEN``, ``RD_DECERR`` and ``RD_TIMEOUT`` must
follow the records, ``RD_STRAY`` must cover the stray beats, and memory must
equal ``expect.hex``, which allows writes only to the outputs, run tables,
checkpoint areas and rings. The per-attempt watchdog is 150,000 cycles.

You run the seeds of your choice with ``make soak-top SOAK_SEEDS="1 2 3"
SOAK_LEVELS=8``, which is not part of ``make test``. It writes the cases to
``build/soak`` and builds the ``LEVELS`` 8 bench in ``build/tb-l8`` (the
``LEVELS`` 12 seeds use the usual bench). A seed is committed as
``dv/tests/cases/soak_l<levels>_s<seed>`` and runs as
``test-top-soak_l<levels>_s<seed>``. ``make test`` runs the ``LEVELS`` 12
seeds 1 and 2 (``test-top-soak_l12_s1``, ``test-top-soak_l12_s2``, about
35 s of CPU each without coverage), because the ``LEVELS`` 8 bench would
add a build of about 10 CPU minutes. ``make test-model-soak`` writes the
committed seeds again and compares them with the tree.

The counts of stops and ``CKPT_INFO`` checks below are added up from the
summary lines of the seeds' logs.

.. list-table::
   :header-rows: 1

   * - Run
     - Seeds
     - Attempts
     - Result
   * - ``make soak-top SOAK_LEVELS=8``
     - 1 to 100
     - 2,487
     - Every seed but 95 passes. In seed 95, job 18 resumes a merge checkpoint with 16 entries committed and meets ``DECERR`` on the first chunk of run 4, and its record names offset 2 where the model gives 0, the first entry of the chunk. 334 of the 968 stops written land after the walk's last beat and before the first chunk AR, 112 of them on a resume that read no chunk. ``CKPT_INFO`` is checked after 2,402 records (137 with flag [1]) and skipped after 85. Checkpoint writes fail in 45 resumes whose own area lies apart from the loaded one, 50 whose own area is on or across it and 178 fresh jobs, and 24 of the 52 chunk faults on later attempts are reached.
   * - ``make soak-top SOAK_LEVELS=12``
     - 1 to 12
     - 142
     - Every seed passes. 27 of the 55 stops written land after the walk's last beat and before the first chunk AR. ``CKPT_INFO`` is checked after 137 records (9 with flag [1]) and skipped after 5. Checkpoint writes fail in one resume apart from the loaded area, two on or across it and five fresh jobs.


Idle budget of short run formations
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A run formation of a few entries reaches few leaves, so at ``LEVELS`` 12 the
run former announces most of the 4,096 leaves as empty when the job starts.
A job that stops during that time must still be idle, with its checkpoint
and records written, within 4,096 cycles of its last AXI response.
``dv/model/gen_rf_budget_cases.py`` writes these cases in the soak format at
``LEVELS`` 12. Reads are answered 500 cycles after AR at full bandwidth and B
50 cycles after the last W beat, as in the performance targets. Each case
submits one run formation of 32-byte entries, which is stopped once and then
resumed. The resume must complete good with the output, run table and record
totals of the uninterrupted job. The record of a ``DECERR`` names the leaf
of the failed chunk as its run, which is the chunk's index in the first tile
(interface specification, Errors, and ``doc/run_former.rst``).

.. list-table::
   :header-rows: 1

   * - Case
     - Entries
     - Stop of the first job
   * - ``rf_budget_decerr_2``
     - 2
     - ``DECERR`` on the chunk of entries 0 and 1 (run 0)
   * - ``rf_budget_decerr_16``
     - 16
     - ``DECERR`` on the chunk of entries 12 to 15 (run 3)
   * - ``rf_budget_decerr_62``
     - 62
     - ``DECERR`` on the chunk of entries 4 to 7 (run 1)
   * - ``rf_budget_preempt_2``, ``_16``, ``_62``
     - 2, 16, 62
     - ``PREEMPT`` 100, 300 and 600 cycles after the first input AR
   * - ``rf_budget_abort_16``
     - 16
     - ``ABORT`` 200 cycles after the first input AR

The key ``idle_budget <job>`` judges the job of that doorbell count (from 0)
at the ports. It can be given in checkpoint plans and soak cases. The
testbench (``dv/tb/tb_idle_budget.svh``) takes the last ``RLAST`` or B
handshake before the job's first AW into its checkpoint area and the first
``STATUS`` read issued after the completion record's B that returns ``BUSY``
clear. The distance between the two must be at most 4,096 cycles. The job
must write its checkpoint, and a planned job that is never judged fails the
case. The figure is printed as ``MEASURE <case>_idle_budget_job<job>`` with
the first checkpoint AW and the record B relative to the last response. The
soak flow reads ``STATUS`` right after every record, so the read that finds
``BUSY`` clear comes a few cycles after it clears. For the ``DECERR`` cases the
soak also holds ``CKPT_CYCLES`` to 4,096.

``make test-model-rf-budget`` writes the cases again and compares them with
the tree. ``make probe-rf-budget``, which is not part of ``make test``,
writes 12 cases into ``build/rf-budget-probe`` and runs them on the
``LEVELS`` 12 bench, ``RF_BUDGET_PROBE_JOBS`` at a time (2 by default). Each
case holds run formations of one size (2, 3, 5, 8, 15, 16, 17, 31, 32, 33,
48 or 62 entries, with 16-, 32- and 64-byte entries in turn), each stopped
0 to 600 cycles after its first input AR in steps of 50 and resumed.
``PREEMPT`` and ``ABORT`` alternate over the steps. A stop planned at 0 cycles
is written 1 cycle after the AR. The summary gives the worst figure and fails
on any case without ``PASS``.

The figures below were measured with seed 1. The column before the mend is
the same testbench on the RTL of commit c10064e, before the run former ended
its sweep of unreached leaves when the job stops.

.. list-table::
   :header-rows: 1

   * - Case
     - Before the mend (c10064e)
     - Current design
   * - ``rf_budget_decerr_2``
     - 4,289 cycles (``CKPT_CYCLES`` 4,285), fails
     - 2,236 cycles, passes
   * - ``rf_budget_decerr_16``
     - 4,280 cycles (``CKPT_CYCLES`` 4,276), fails
     - 2,230 cycles, passes
   * - ``rf_budget_decerr_62``
     - 4,244 cycles (``CKPT_CYCLES`` 4,240), fails
     - 2,206 cycles, passes
   * - ``rf_budget_preempt_2``
     - 4,233 cycles, fails
     - 2,180 cycles, passes
   * - ``rf_budget_preempt_16``
     - 4,224 cycles, fails
     - 2,174 cycles, passes
   * - ``rf_budget_preempt_62``
     - 4,188 cycles, fails
     - 2,150 cycles, passes
   * - ``rf_budget_abort_16``
     - 4,224 cycles, fails
     - 2,174 cycles, passes
   * - ``make probe-rf-budget``, 156 stopped jobs
     - not run
     - 2,118 to 2,181 cycles, every case passes

On the current design the first checkpoint AW comes 1,482 to 1,545 cycles
after the last response over the cases and the probe. Before the mend it came
3,552 to 3,597 cycles after it in the cases.

Reset tests
~~~~~~~~~~~

``test-top-reset-mid`` starts the case and waits at least 1,000 cycles after
the doorbell (``RESET_AT``) and then for a cycle with a read or write burst
outstanding, in which it asserts ``rst_n``. Every VALID and READY output and
``irq`` must be low in the second and in the last reset cycle. In the first
cycle after reset, the harness issues an AXI-Lite read of ``ID`` and a write
of ``IRQ_ENABLE``. That cycle is the one that follows the first rising edge
with ``rst_n`` high. Both accesses must be accepted in that cycle, ``RREADY``
must be high in it, and ``ID`` and the written value must read back. The
memory is then reloaded from ``mem.hex``, the write record is cleared and the
case runs from scratch to ``PASS``. ``test-top-reset-first`` does the same
first-cycle access after the initial reset and then runs the case.

Both reset targets use ``tb_smoke_merge1`` with their own seeds (3 and 7), so
they also start from other random initial RAM and register contents than the
case targets, which all use seed 1.

Three more targets reset the block while one port is busy, on ``two_jobs``
(64-byte entries, so chunk reads are four-beat bursts) with seed 5 and
``+reset_port=<port>``. Each waits 2,000 cycles after the doorbell and then
for the busy cycle in the table. Every VALID and READY output and ``irq`` are
checked in every reset cycle after the first. The AXI-Lite read and write of
the first cycle after reset are made as above. The read or write model then
sends one late response for each burst that was outstanding at the reset (up
to four, ``OKAY`` with ``RLAST``), starting in the first cycle after reset.
The block must take the first of them in that cycle and count every one in
``RD_STRAY`` or ``WR_STRAY``, which the harness adds to the case's expected
counters. ``STATUS.BUSY`` must be clear, and the case then runs from scratch
and must pass every check.

.. list-table::
   :header-rows: 1

   * - Target
     - Reset while
     - First cycle after reset
   * - ``test-top-reset-rd``
     - An R beat is offered with at least two read bursts outstanding
     - Late R beats on the old ARIDs, dropped and counted in ``RD_STRAY``
   * - ``test-top-reset-wr``
     - A W beat is offered with at least two write bursts awaiting B
     - Late B responses on the old AWIDs, dropped and counted in ``WR_STRAY``
   * - ``test-top-reset-axil``
     - Reads or writes are outstanding and an AXI-Lite write of ``TIMEOUT`` and a read of ``ID`` wait with ``BREADY`` and ``RREADY`` low, so ``BVALID`` and ``RVALID`` are high
     - The AXI-Lite read and write above. ``TIMEOUT`` must read its reset value.

``test-top-reset-wr-nolate`` repeats ``test-top-reset-wr`` with
``+reset_no_late``, so no late B follows the reset.

Top-level results
~~~~~~~~~~~~~~~~~

The top-level targets run on the product build (``LEVELS`` 12) with seed 1,
the reset targets with their own seeds. The checkpoint budget is 1,464 cycles
at the ports (``CKPT_CYCLES`` 1,466) in ``make test-top-ckpt_slverr_4095``,
823 cycles (``CKPT_CYCLES`` 825) in ``make test-top-ckpt_budget_preempt`` and
705 cycles from the time-out (``CKPT_CYCLES`` 704) in
``make test-top-ckpt_wr_timeout``, against 4,096.

Error and recovery cases
~~~~~~~~~~~~~~~~~~~~~~~~

``dv/model/gen_error_cases.py`` writes twelve checkpoint plans into
``build/cases-errors/`` (``make cases-errors``). Each plants one
uncorrectable error of staging or the merge tree in the middle of a merge of
64-byte or 16-byte entries, and then submits the same merge again on the
block without a reset (``ckpt_fresh``). The output area is scrubbed before
the second job (``ckpt_scrub``), so the final compare sees only what that job
wrote. ``make test-top-errors`` runs the cases one after another, and
``test-model-errors`` cross-checks them with NumPy. You can write one case
with ``python3 dv/model/gen_error_cases.py --only <case>``.

In the payload, key and parity cases run 12 holds 32 entries below every
other key and then 8 entries at the median key, so entry 37 leaves the tree
in the middle of the output and its own chunk waits in staging behind the
entries of the same key.

.. list-table::
   :header-rows: 1

   * - Case
     - Planted fault
     - Record of the failed job and further checks
   * - ``err_pay_ecc_64b``, ``_16b``
     - Two bits of the staged payload quarter of entry 37 of run 12 (``ckpt_pay_flip``)
     - ``PAY_ECC``, run 12, offset 37. No output AW from the burst that holds the entry (``ckpt_write_stop``), ``ECC_PAY_UNCORR`` 1 and ``ECC_PAY_CORR`` 0.
   * - ``err_key_ecc_64b``, ``_16b``
     - Two bits of the key slot codeword of the same entry (``ckpt_key_flip``)
     - ``KEY_ECC``, run 12, offset 37, ``ECC_KEY_UNCORR`` 1 and ``ECC_KEY_CORR`` 0
   * - ``err_free_ecc_64b``, ``_16b``
     - Two bits of the free-line list word written by return 1,000, in a 4,096-run merge that takes more lines than the pool holds (``ckpt_free_flip``)
     - ``FREE_ECC``, run 0, offset 0
   * - ``err_fcst_parity_64b``, ``_16b``
     - A key bit of the level-1 forecast node word of run 1717, after every write of it from 30% of the output on (``fcst_node_flip``)
     - ``FCST_PARITY``, run 1717, offset 0
   * - ``err_tree_parity_64b``, ``_16b``
     - The parity bit of entry 37 of run 12 in the cell 2 store, armed at 30% of the output (``ckpt_parity_flip``)
     - ``TREE_PARITY``, run 12, offset 5. No output AW from the burst that holds the entry, ``TREE_PARITY`` counter 1.
   * - ``err_tree_table_64b``, ``_16b``
     - One leaf arrival-table read of runs 36 and 37 after 30% of the output (``ckpt_tree_flip``). Run 37 is empty, so the record can name only run 36.
     - ``TREE_TABLE``, run 36, offset 12, ``TREE_TABLE`` counter 1

Each failed job must write a checkpoint whose committed counts are a prefix
of the model's order that is already in memory, and its record totals must
equal those of the checkpoint. The second job must complete good with the
model's output bytes, counts and sums, which a ``LINE_LOST`` fault would
prevent, and ``JOBS_DONE`` and ``JOBS_FAILED`` must each read 1.

The failed job's output is bounded only where the specification fixes it.
``doc/output.rst`` marks the line of an entry whose payload read fails, and
every entry from the first ``TREE_PARITY`` report on, as bad, and the write
manager issues no burst from a bad line on. The specification does not say
which bursts may still go out after ``KEY_ECC``, ``FREE_ECC``,
``FCST_PARITY`` or ``TREE_TABLE``, so those cases check the committed prefix
only.

The results below are from ``make test-top-err_<case>`` on the product build
with seed 1. Every case passed.

.. list-table::
   :header-rows: 1

   * - Case
     - Entries committed by the failed job
     - Output position of the planted entry
   * - ``err_pay_ecc_64b``, ``_16b``
     - 972 of 1,914, 1,008 of 1,992
     - 975, 1,013
   * - ``err_key_ecc_64b``, ``_16b``
     - 964 of 1,965, 912 of 1,876
     - 999, 955
   * - ``err_free_ecc_64b``, ``_16b``
     - 16,660 of 40,904, 106,288 of 141,347
     - none
   * - ``err_fcst_parity_64b``, ``_16b``
     - 20,396 of 66,258, 20,944 of 66,282
     - none
   * - ``err_tree_parity_64b``, ``_16b``
     - 948 of 1,897, 944 of 1,892
     - 965, 964
   * - ``err_tree_table_64b``, ``_16b``
     - 612 of 1,895, 592 of 1,870
     - none

Run-formation and read-port cases
---------------------------------

``dv/model/gen_runform_cases.py`` writes the cases below into
``build/cases-runform/`` (``make cases-runform``, and ``make
cases-runform-large`` for the two 32-tile cases). Each case gets a target
``test-top-<case>`` that runs it in ``tb_top``, and ``test-model-runform``
checks every case with NumPy. The expected values come from the reference
model with run formation and resume enabled. A job can read what an earlier
job of its case wrote, so a merge can run over a formed run table.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``rf_lengths``
     - Run formation of 0, 1, 15, 16 and 17 entries at all three entry sizes
     - Good, no output and no run table for 0 entries
   * - ``rf_tile_edges``
     - 8,191, 8,192 and 8,193 entries, and two tiles and 777 entries (R2)
     - Good, the last group of every short tile is partial
   * - ``rf_types_16b``, ``_32b``, ``_64b``
     - Every column type, order and null mode, NaN, -0.0 and +0.0 in both orders
     - Good
   * - ``rf_equal_tile``
     - Every key equal over a full tile and a second tile of 100 entries
     - Good, each tile in input order
   * - ``rf_tile_ends``
     - 8 tiles of 16-byte entries with a 20-cycle read latency (R8)
     - Good, rate reported without a target
   * - ``rf_preempt_mid``
     - 6 tiles and 1,000 entries, preempted 3,000 entries into tile 3, then resumed
     - Preempted with a checkpoint at tile 3, then good with the uninterrupted output
   * - ``rf_preempt_boundary``
     - The same, preempted when the last output beat of tile 1 is written
     - Preempted with a checkpoint at tile 2, then good
   * - ``rf_preempt_table``
     - Preempt at the AW of the run-table write
     - Good, the preempt is ignored
   * - ``rf_slverr_x3``
     - An input burst of tile 3 answers ``SLVERR`` three times, then a resume
     - ``RD_SLVERR`` with a checkpoint, then good
   * - ``rf_stage_ecc2``
     - Two bits flip in the staged payload of an input burst of tile 2, then a resume
     - ``PAY_ECC`` with a checkpoint, then good
   * - ``rf_gab_ecc2``
     - Two bits flip in the group assembly buffer word of entry 1,611 of tile 1, then a resume
     - ``RF_ECC`` with run 1, offset 1,611 and a checkpoint, then good
   * - ``rf_two_pass``
     - Run formation of 3 tiles and 1,234 entries, then a merge of the run table it wrote
     - The merge output is the stable sort of the whole input
   * - ``rf_fill_stops``
     - A job of 2 tiles and 300 entries preempted at the AR of an input burst of tile 0, its resume preempted the same way and resumed again, and a job of 1 tile and 900 entries whose tile-0 input burst answers ``SLVERR`` three times, then resumed
     - Checkpoints with no tile done, then good with the uninterrupted output
   * - ``rf_preempt_resumed``
     - 3 tiles and 500 entries preempted 3,000 entries into tile 1, a resume preempted at the AR of a count line of its checkpoint, a second resume preempted 3,000 entries into tile 2, then its resume
     - Checkpoint at tile 1, then preempted with flag [1] and nothing written, then a checkpoint at tile 2 holding the original descriptor, then good
   * - ``rf_ckpt_bad``
     - Six resumes of checkpoints of a 3-tile and 500-entry job, each breaking one tile-boundary rule, then a resume of the intact tile-2 checkpoint
     - ``CKPT_BAD`` with flag [1], zero counts and nothing written, then good
   * - ``rf_desc_align``
     - Run-formation descriptors with ``src_addr`` aligned to the entry size but not to four entries at all three sizes, then two aligned to four entries but not to 256 bytes
     - ``DESC_BAD`` with nothing written, then good
   * - ``rf_desc_tiles``
     - Run-formation descriptors of 4,096 tiles and one entry and of 2\ :sup:`40` - 1 entries over an empty input area, then a job of 100 entries
     - ``DESC_BAD`` with no input read and nothing written, then good
   * - ``rf_ckpt_in_bad``
     - Resumes of tile-2 checkpoints of a 3-tile and 300-entry job with ``in_count`` 4 above the boundary, ``in_count`` one tile short and bit 0 of ``in_sum`` flipped, then a resume of the intact checkpoint
     - ``CKPT_BAD`` with flag [1], zero counts and nothing written, then good
   * - ``rf_status_resumed``
     - 3 tiles and 700 entries preempted 2,000 entries into tile 1, then its resume
     - Checkpoint at tile 1, then good with ``RF_STATUS`` 4 tiles and ``ACTIVE`` clear
   * - ``rf_stop_edges``
     - 3 tiles and 500 entries preempted 3,000 entries into tile 1 and aborted at the AW of the first count burst of its checkpoint, then its resume, then a job of 2 tiles and 700 entries aborted 2,000 entries into tile 1
     - Preempted with a checkpoint at tile 1 and ``CTRL.ENABLE`` still set, then good, then aborted with a checkpoint at tile 1 and the output of tile 0
   * - ``rf_perf_64b``, ``rf_perf_16b``
     - 32 tiles of random 8-byte keys at 64 and 16 bytes, 500-cycle read latency
     - Good, at least 0.85 entries per cycle, ``RF_TILES`` 32
   * - ``merge_disjoint``
     - 64 presorted runs of 24 entries, every key of run r below every key of run r + 1
     - Good, rate reported without a target
   * - ``merge_few_keys``
     - 4,096 runs of 6 entries over three distinct keys
     - Good, rate reported without a target

A preempted job completes with status preempted, unit 1 and code ``PREEMPTED``
and writes no error record. Its record counts and sums depend on when the
preempt lands, so they are not compared. A checkpoint is compared byte for
byte wherever its boundary is fixed by the stimulus: a preempt well inside a
tile or after its last beat, and any stop while tile 0 still loads, which
leaves no tile done. ``test-model-runform`` checks every compared checkpoint
against the tiles that NumPy finds before the stop (the descriptor copy, the
totals, ``tiles_done`` and every count, but not the normalized last key). In
``rf_slverr_x3`` and ``rf_stage_ecc2`` the fault falls in a later tile, so the
boundary depends on timing and only the resume judges the checkpoint. Every
stop case also checks ``CKPT_WRITTEN`` and ``RF_TILES``, which counts every
tile once over the stopped job and its resumes.

In ``rf_ckpt_bad`` each rule is broken on its own where the checkpoint allows
it:

- four committed entries moved from tile 1 into tile 2, with the arrived counts alike
- an arrived count of 256 in tile 2, with exact committed counts
- ``tiles_done`` 1 with the counts of two tiles
- a consistent checkpoint 256 entries into tile 2, as a merge would write it
- ``tiles_done`` 5 with every one of the four tiles committed
- an arrived count for tile 4, past the last tile

``test-model-runform`` recomputes the tile-boundary checkpoint with NumPy for
each of them, and a resume of any checkpoint that differs from it must fail
with ``CKPT_BAD`` and write nothing.

The ``out`` preempt trigger fires in ``rf_preempt_mid`` and
``rf_preempt_boundary``, the ``aw`` preempt trigger in ``rf_preempt_table``
and ``rf_preempt_resumed``, and the ``ar`` preempt trigger in
``rf_fill_stops`` and ``rf_preempt_resumed``, and the ``aw`` abort trigger
in ``rf_stop_edges``. The ``out`` and ``ar`` abort triggers have been run only
on copies of ``merge_2runs``, where each stopped the merge job. A case fails
when one of its stops never fires.

An abort clears ``CTRL.ENABLE``, and this harness does not set it again, so
an aborted run formation must be the last job of its case. No resume then
rewrites its output, so ``test-model-rf-stops`` compares its checkpoint and
the output of its finished tiles with NumPy, and the rest of its output area
may be written. A stop that lands in the checkpoint area of a job that has
already stopped is taken as part of that job's stop.

Each run stages two chunks, and a merge stalls for a read latency whenever
the run that holds the smallest key runs dry. A merge of a few long runs is
therefore bound by the read latency and not by the tree. The merge of
``rf_two_pass`` (four runs, 25,810 entries) takes about 1.4 million cycles,
about nine entries per read latency. The cycle watchdog of a case allows one
read latency for every four entries of each run of a merge job beyond the
eight that are staged first.

The 0.85 target is judged from the first to the last output W beat, as the
interface specification defines the run-formation rate. That span leaves out
the fetch and sort of the first tile, so each rate case also prints
``<case>_rate_from_doorbell``, taken from the doorbell to the last output
beat, without a verdict.

The 0.85 target does not tell a correct tile end from one that costs a
compare slot, because the review puts that fault at about 0.867 entries per
cycle. ``rf_tile_ends`` therefore runs tiles whose reads take a quarter of
their merge time, so the tree sets the rate. A tile of 8,192 entries then
takes about 8,192 cycles, and about 9,216 if every leaf pair of cell 12
spends a compare slot on its tile end, so a rate near 0.89 rather than near
1 points at that fault. The figure has no target in the requirements and is
reported only.

The cases read two points of the interface specification as follows.

- The run table is written after the last output burst has been
  acknowledged, so a preempt during that write is ignored and the job
  completes good.
- The ``run`` and ``offset`` fields of a read or staging fault in run
  formation are not compared. The specification defines them for a read
  fault (the leaf and the offset from the chunk's first entry) but not for
  ``PAY_ECC``.
- A run-formation checkpoint whose counts are not exactly its finished tiles
  fails with ``CKPT_BAD``, and this covers the arrived counts as well as the
  committed counts.
- The record of a resume preempted while it loads its checkpoint has flag [1]
  and no checkpoint, and its counts and sums are not compared.
- ``RF_STATUS`` is compared after a resume only in ``rf_status_resumed``.
  It must show every tile of the whole job, because ``doc/run_former.rst``
  seeds the count with ``tiles_done`` of the checkpoint.
- A run-formation checkpoint must carry ``in_count`` and ``in_sum`` equal to
  ``out_count`` and ``out_sum``, because both totals are taken at the same
  tile boundary. The model fails the load with ``CKPT_BAD`` otherwise, and a
  descriptor of more than 4,096 tiles with ``DESC_BAD``.

``stage_ecc2`` arms the staging fault injector ``dv/tb/tb_stage_fault.sv``,
which the bench compiles whenever the file is present. Without it the case
fails at the ``job.txt`` parse. The fault address names a burst of four
entries. Input bursts of other sizes would not meet the ``rd_slverr`` address
in ``rf_slverr_x3``, so both fault cases use 64-byte entries, whose chunk is
the 256-byte maximum burst.

Read-port figures
~~~~~~~~~~~~~~~~~

``dv/tb/tb_port_mon.sv`` is bound to ``ibs_top`` and watches the AXI read port.
In every case with ``measure_rate`` or ``report_rate`` it prints the figures
below over the window from the first AR handshake to the last ``RLAST``. An
ID is in use from its AR handshake to its ``RLAST``.

.. list-table::
   :header-rows: 1

   * - ``MEASURE`` line
     - Meaning
   * - ``<case>_rd_id_reuse_mean``, ``_max``
     - Cycles from an AR handshake to the next AR handshake with the same ID
   * - ``<case>_rd_ids_in_use_mean``
     - IDs in use, averaged over the cycles of the window
   * - ``<case>_rd_ar_idle_id_free``
     - Cycles with ``ARVALID`` low while fewer than 128 IDs are in use
   * - ``<case>_rd_rvalid_no_rready``
     - Cycles with ``RVALID`` high and ``RREADY`` low

The read scheduler's own breakdown of idle cycles by cause is in its bound
checker and is not repeated here.

Results
~~~~~~~

These figures were measured on the product build with the targets named, on
seed 1.

.. list-table::
   :header-rows: 1

   * - Target
     - Measured or seen
   * - ``test-top-ckpt_table_ecc``
     - Both count-table errors give a checkpoint with flag [0] clear, record flag [0] clear and ``CKPT_UNCORR`` counting them. The rerun of the merge is good.
   * - ``test-top-ckpt_wr_timeout``
     - ``WR_TIMEOUT`` (unit 6, run 21, offset 37, the first entry of the held burst) in the resumed job, whose drain writes on ID 1. The next resume is good on ID 1, and the resume after the reset is good on ID 0. The record B follows the time-out by 705 cycles at the ports (target 4,096) and ``CKPT_CYCLES`` reads 704. Passes with ``check_write_ids``.
   * - ``test-top-ckpt_unit_faults``
     - ``CKPT_ECC`` (unit 8, run 0) with a cleared checkpoint, ``STATE_ECC`` (unit 2, run 20, offset 0) and ``TREE_TABLE`` (unit 4, run 36, offset 12) in resumed jobs, each with a checked checkpoint, then a good resume. Passes.
   * - ``test-top-ckpt_codes_out``
     - ``OUT_ORDER`` (unit 7, run 25, offset 25), ``COUNT`` (unit 7, out 1,864 of 1,865 entries) with a cleared checkpoint, ``KEY_ECC`` (unit 4, run 12, offset 37) and ``ORDER_ECC`` (unit 7, run 40, offset 0) in resumed jobs, then a good resume. Passes.
   * - ``test-top-ckpt_tree_parity``
     - ``TREE_PARITY`` (unit 4, run 45, offset 0) in the resumed job, then a good resume. Passes.
   * - ``test-top-ckpt_info``
     - ``LOADING`` set on all 1,376 reads during the load of 129 checkpoint bursts, ``CKPT_INFO`` 0 once each job runs, ``DESC_BAD`` with flags 0 for the bad resume descriptor. Passes. The load took about 14,000 cycles at 500 cycles of read latency, which has no target.
   * - ``test-top-rf_gab_ecc2``
     - ``RF_ECC`` (unit 9, run 1, offset 1,611) with a checkpoint and ``ECC_KEY_UNCORR`` 1 as expected, then a good resume. Passes.

The read-port figures of the merge cases follow, from the make targets named.

.. list-table::
   :header-rows: 1

   * - Target
     - Rate (entries per cycle)
     - AR to AR, same ID (mean, max)
     - IDs in use (mean)
     - AR idle with an ID free
     - ``RVALID`` without ``RREADY``
   * - ``test-top-perf-64b``
     - 0.9942 over the middle 80% (target 0.99), 0.9618 whole
     - 514, 3,568 cycles
     - 121.7
     - 19,334 of 276,220 cycles (7%)
     - 0
   * - ``test-top-perf-32b``
     - 0.9980 over the middle 80% (target 0.99), 0.9643 whole
     - 505, 3,541 cycles
     - 121.0
     - 22,336 of 272,613 cycles (8%)
     - 0
   * - ``test-top-perf-16b``
     - 0.9980 over the middle 80% (target 0.99), 0.9650 whole
     - 504, 3,541 cycles
     - 119.9
     - 26,108 of 274,318 cycles (10%)
     - 0
   * - ``test-top-merge_disjoint``
     - 0.0202 (no target)
     - 1,225, 3,540 cycles
     - 2.3
     - 83,746 of 84,134 cycles (99.5%)
     - 0
   * - ``test-top-merge_few_keys``
     - 0.2502 (no target)
     - 543, 5,697 cycles
     - 106.3
     - 18,140 of 39,776 cycles (46%)
     - 0

The read window runs from the first AR to the last ``RLAST``, so it contains
the start and the end of the job. Inside the steady-state window the read
scheduler's checker counts far fewer cycles with an ARID free and no burst
waiting for it (``doc/read_sched.rst``), so most of the idle cycles with an ID
free in the rate cases lie outside that window.

With presorted disjoint runs only one run drains at a time, and a run holds
at most eight entries between its read and its output. Every chunk after
the first two therefore waits for a full read round trip, so the rate is
about 24 entries per two round trips of about 600 cycles, and 2.3 IDs are in
use on average.

With three distinct keys over 4,096 runs, the last read completes in cycle
39,866 while the output runs from cycle 21,590 to cycle 119,817. The limit is
then inside the block and not at the read port. Entries of equal keys leave
in run order, so successive winners come from neighbouring leaves under one
channel below the depth boundary, which is the pattern in which
``test-tree-deep`` measures cells 6 and 7 at 0.7155 and 0.3702. This cause has
not been confirmed by a probe.

Merge tree testbench
--------------------

The merge tree has its own testbench in ``dv/unit/tree``. It is written from
the interface specification and the ports of ``ibs_tree`` alone. The bench
plays staging on ``ibs_keyslot_if`` and the output assembler on
``ibs_tree_out_if``, drives ``ibs_job_if`` as the job engine does, and compares
every root entry with a reference list that it computes itself. The tree's
bound checker (``dv/checkers/ibs_tree_chk.sv``) and the FIFO checker are
compiled in when they exist, so their assertions run in every test.

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``tb_tree_pkg.sv``
     - Job image (runs, chunks, keys, injected bit flips) and the progress counters that the bench modules share
   * - ``tb_tree_ref.sv``
     - Reference list: a stable merge sort of every key on (tile, key, run, entry index)
   * - ``tb_tree_leaves.sv``
     - Staging model: key slots, read port, chunk announcements, refills, pop checks
   * - ``tb_tree_root.sv``
     - Output assembler model: credits, root entry checks
   * - ``tb_tree.sv``
     - Top level, job generators, tests, measurements

Running it
~~~~~~~~~~

Each test is a make target with a fixed seed. You can run one with, for
example, ``make test-tree-rate``. The verdict goes to
``build/results/<target>.result`` and the log next to it. Tests that use the
same tree size share one Verilator build under ``build/tree-tb/``. To run a
binary by hand, pass ``+test=<name>``, ``+seed=<n>`` and, where it applies,
``+jobs=<n>`` or ``+length=<n>``.

.. list-table::
   :header-rows: 1

   * - Target
     - LEVELS
     - Stimulus
   * - ``test-tree-basic``
     - 3
     - 16 random jobs, 6 jobs with every key equal, then 16 random jobs with ``KEY_W`` 4
   * - ``test-tree-l8``, ``test-tree-l12``
     - 8, 12
     - Random jobs with starved leaves, zero-length and short runs, runs that start mid-chunk and run counts below ``2**LEVELS``
   * - ``test-tree-equal``
     - 12
     - Every key equal across all 4,096 leaves, once with starved leaves and once with immediate refills
   * - ``test-tree-deep``
     - 12
     - For each cell k from 1 to 7, the leaves below channel 0 of cell k hold every small key, so cell k sees an unbroken run of requests to channel 0
   * - ``test-tree-backpressure``
     - 8
     - Random request gaps and pauses of up to 300 cycles, with 1 to 16 credits
   * - ``test-tree-ecc``
     - 8
     - Single-bit flips in 4% of keys, then one double-bit flip in a refilled chunk, then a clean job
   * - ``test-tree-abort``
     - 8, 3, 12
     - ``stop`` during the initial fill, after a third of the entries, 5 entries before the end and during leaf starvation, a reset in mid-traffic, each followed by a clean job
   * - ``test-tree-rate``
     - 12
     - 4,096 runs of 48 random 8-byte keys, immediate refills, the root requesting whenever a credit is free
   * - ``test-tree-local``
     - 3, 8
     - Run formation with one full tile, two full tiles, three tiles with a short last one, seven tiles and a single group of 5 entries
   * - ``test-tree-local-rate``
     - 12
     - Run formation of 8 full tiles with always-ready leaves and root, rate per tile and over tiles 2 to 5 against 0.85
   * - ``test-tree-table``
     - 8, 12
     - One bit flipped in a leaf table read (the arrival word on the item port, the pop word on the live port, both words on the arrival port, the chunk word), each job expected to end with ``TREE_TABLE`` for the flipped run, each followed by a clean job. At ``LEVELS`` 12 also the parity bit of a store pop, store push, cell decision, cell wake and cell dequeue table read, each expected to end with ``TREE_TABLE`` for the channel and level of the table

Staging model
~~~~~~~~~~~~~

A merge run is cut into chunks of four entries by entry index, and chunk n of
the run goes into key half n mod 2, so the first chunk always lands in half 0.
A run that starts mid-chunk, as after a resume, keeps its slot positions. Each
key is written as an ``ibs_secded_enc`` codeword, and the chunk is announced
with ``avail`` in the same cycle, because a key written in cycle t is readable
by a read in cycle t + 1. The model announces at most one chunk per cycle.
First chunks, and chunks of runs with no unpopped key, go ahead of other
chunks, as in the read scheduler. A half is refilled with the run's next chunk
once every key in it has been popped on ``keys.pop_*``, after a delay that the
test draws (0 in the rate and deep tests, up to 1,500 cycles in the starvation
tests). A zero-length run gets one ``avail`` with count 0 and ``last`` set.
Runs at or beyond ``num_runs`` get no event.

Reads are answered ``KEYSLOT_RD_LAT`` cycles after the request. In cycles
without read data the model drives random codewords, and every slot holds
random bits before its first write, since the tree must not depend on slot
contents that were never announced.

The root model sends ``req`` pulses while fewer than 16 credits are
outstanding (1 to 16 in the backpressure test). The ``fin`` entry uses a
credit like any other entry.

Checks
~~~~~~

.. list-table::
   :header-rows: 1

   * - Check
     - Rule
   * - Reference
     - Root entry n equals entry n of the reference list in key, run, tag and ``eot``. The tag is ``{0, half, slot}`` of the key's position.
   * - Run sequence
     - Every root entry is the next unconsumed entry of its run (stability, nothing lost or duplicated)
   * - Pair order
     - (key, run) never decreases within a tile
   * - Credits
     - An entry is presented only against a ``req`` from an earlier cycle
   * - End of job
     - One ``fin`` entry after exactly every real entry, and no entry after it
   * - Pops
     - ``keys.pop_*`` names each run's positions in entry order, only for announced keys that the tree has read since they were written. Every key is popped before it leaves the root.
   * - Pop reports
     - ``pop`` names the same positions in order and carries the key as written, corrected when one bit was flipped
   * - Key ECC
     - With single flips, ``ecc_key_corr`` pulses at least once per flipped key. Without flips it never pulses, and ``ecc_key_uncorr`` and ``err`` stay quiet.
   * - Key ECC, double flip
     - Exactly one ``err`` report with unit 4, code ``KEY_ECC`` (0x21) and the run, and at least one ``ecc_key_uncorr`` pulse
   * - Events
     - The tree drives no ``evt_t`` bit of another unit
   * - Idle
     - ``tree_idle`` rises within 5,000 cycles of ``stop`` and within 8 x ``2**LEVELS`` + 2,000 cycles of ``flush`` or reset. While it is high after a stop, a flush or a reset, no entry, pop or pop report appears.
   * - Progress
     - A job fails after 40,000 cycles without a pop or a root entry

After an uncorrectable error the bench raises ``stop`` and stops comparing root
entries, because the damaged key may still leave the root. Entries that leave
after an ordinary ``stop`` are still compared with the reference.

Measurements
~~~~~~~~~~~~

The rate test measures from root entry 10% to root entry 90% of the job. The
deep test measures each cell's run from a quarter of the small keys to 95% of
them, starting no earlier than 2 x ``2**LEVELS`` cycles after the first entry,
when every run has been announced. ``pred_hold_rate`` is the number of
``pred_hold`` pulses per cycle in the same window.

.. list-table::
   :header-rows: 1

   * - Measurement
     - Target
   * - ``tree_rate``
     - at least 0.99 entries per cycle
   * - ``pred_hold_rate``
     - below 0.005 holds per cycle
   * - ``deep_rate_cell1`` to ``deep_rate_cell7``
     - at least d(k) less 0.01, with d(k) read from the cycle model's output (``doc/interface.rst``)

Run formation
~~~~~~~~~~~~~

The bench sets ``opcode`` to ``OP_RUNFORM`` and ``num_runs`` to
``2**LEVELS``. A tile holds 4 x ``2**(LEVELS-1)`` entries. Each group of 16 is
sorted, and positions 4i to 4i + 3 of a tile go to leaf i of the tile's half
(the left half for even tiles). Each leaf gets one chunk per tile, with
``eot`` set and its positions alternating between key halves from tile to
tile. The chunk of tile t + 2 is announced only after the ``eot`` entry of
tile t has left the root. A leaf's chunk in the last tile of its half carries
``last``. A leaf that the short last tile does not reach gets a count-0
``avail`` with ``last`` when that tile is announced, and with a single tile the
right half gets these at job start. The expected stream is each tile's entries
sorted on (key, leaf), tile after tile, with ``eot`` on the last entry of each
tile.

The specification leaves the following open, and the bench assumes:

- ``avail_first`` is the key slot position (4 x half + slot) of the first valid key.
- The tag in run formation is also ``{0, half, slot}`` of the key slot position.
- An ``ecc_key_corr`` pulse may come once per decode, so only a lower bound is checked.

Results
~~~~~~~

Results on the current tree RTL, with the seeds in ``mk/tree_tb.mk``:

.. list-table::
   :header-rows: 1

   * - Target
     - Verdict
     - Measured
   * - ``test-tree-basic``, ``test-tree-l8``, ``test-tree-l12``, ``test-tree-equal``
     - pass
     -
   * - ``test-tree-backpressure``, ``test-tree-ecc``, ``test-tree-abort``, ``test-tree-local``
     - pass
     -
   * - ``test-tree-rate``
     - pass
     - ``tree_rate`` 1.0000, ``pred_hold_rate`` 0.00000
   * - ``test-tree-deep``, ``test-tree-deep-rate``
     - pass
     - cells 1 to 7: 1.0000, 1.0000, 0.9999, 0.9999, 0.9951, 0.7155, 0.3702
   * - ``test-tree-local-rate``
     - fail (known issue)
     - ``tree_local_rate`` 0.9899, tiles 1 to 7 at 0.9993 to 0.9994

In the deep test the tree records many deferrals although every leaf is
refilled at once (30,035 for cell 7), so the loss comes from the tree and not
from the leaves. Note that below cell 7 the traffic of one deep channel
reaches only 2**(8-k) channels of cell 8, so the depth-2 levels and the stall
predictor bound what cells 5 to 7 can sustain in this pattern.

Coverage
--------

Every Verilator build of ``make test`` carries line and branch counters
(``--coverage-line``) and the cover groups (``--coverage-user``), so the tests
and the coverage share one build and the long cases run once. You can pass
``COVERAGE=0`` to build without them. ``scripts/verilate.sh`` builds each
simulator as ``<name>.bin`` behind a small ``<name>`` script that gives every
run its own counter file in ``build/coverage/runs/``, named after the test.
Verilator writes the counters only after ``$finish``, so
``dv/coverage/ibs_cov_exit.cpp`` replaces its ``vl_fatal`` to write them from
``$fatal``, ``$stop`` and failed assertions too. A failing test therefore
still counts.

``make coverage`` runs ``make test`` and then ``make coverage-report``, which
merges the run files with ``verilator_coverage`` into
``build/coverage/merged.dat`` and judges the merged total with
``scripts/coverage.py``. Only files under ``rtl/`` count, and a file that no
simulation compiles does not appear.

.. list-table::
   :header-rows: 1

   * - Figure
     - Counted as
     - Target
   * - Lines
     - A source line is hit when a line or branch point that lists it has a nonzero count
     - 90% of the RTL's lines
   * - Branches
     - Every branch point (``if`` without ``else``, ``?:``) and every ``if``, ``else`` and ``case`` arm of a line point
     - 90% of the RTL's branches
   * - Cover points
     - Every bin of the cover groups in ``dv/checkers/ibs_cover.sv``
     - every bin hit at least once

The target fails below either figure, when a bin has a count of 0, when no
counter file exists and when an exclusion no longer matches its source line.
The report prints a table per unit (``rtl/`` folder), the count of every bin
and the tests that left no counter file, such as the model checks, and writes
every missed line and arm to ``build/coverage/missed.txt``. For a view of the
source with counts you can run ``verilator_coverage --annotate <folder>
build/coverage/merged.dat``.

Exclusions
~~~~~~~~~~

``dv/coverage/exclusions.txt`` lists every exclusion with its reason, one a
line and tab-separated: the kind (``line`` or ``cover``), the place
(``<file>:<line>`` or the bin's name as the report prints it), the source text
of the line (empty for a bin) and the reason. A ``line`` exclusion takes the
line and every point that starts on it out of both figures. A ``cover``
exclusion takes a bin out of the cover-point target while its count is 0, and
the report prints the reason beside it. An excluded bin that is hit fails the
target, because its reason no longer holds. Only code that cannot be reached
goes there, such as the default arm of a case whose selector can take no
other value.

One bin is excluded: ``record_cg.error.job_unsupported``. ``UNSUPPORTED`` is
the code of a job type that the build leaves out, and this build has merge,
run formation and resume, so no job can complete with it. An opcode outside
the three fails the descriptor check with ``DESC_BAD`` instead.

Cover points
~~~~~~~~~~~~

``dv/checkers/ibs_cover.sv`` is bound to ``ibs_top`` in every top-level
test. It looks at the block's ports and at the interfaces between its units,
and samples its groups with explicit ``sample()`` calls. Verilator ignores
``binsof``, so bins that combine two fields are written as one coverpoint over
their concatenation with a bin for each legal pair.

.. list-table::
   :header-rows: 1

   * - Group and point
     - Bins
     - Sampled
   * - ``column_cg.format``
     - Entry size (16, 32, 64) x key type (``UINT``, ``SINT``, ``F32``, ``F64``, ``BYTES``) x order x null placement (none, first, last), 90 bins
     - Each column of ``job_link.cfg`` at ``job_link.start``
   * - ``record_cg.outcome``
     - Merge, run formation and resume, each good, failed, aborted and preempted
     - Every record write on ``record_link`` while ``CKPT_INFO.WRITING`` is clear
   * - ``record_cg.error``
     - The 23 unit and code pairs of the error code table in the interface specification
     - As above
   * - ``stop_cg.phase_by_type``
     - Merge and run formation in fill, steady state, final burst and checkpoint write, and resume in checkpoint load and the same four
     - Every ``CTRL.ABORT`` or ``CTRL.PREEMPT`` write while ``STATUS.BUSY``
   * - ``stop_cg.kind_by_type``
     - Abort and preempt for each job type
     - As above
   * - ``read_resp_cg``
     - ``RRESP`` ``OKAY``, ``SLVERR`` and ``DECERR``, and an R beat of another ID while a burst is open
     - Every R handshake
   * - ``write_resp_cg``
     - ``BRESP`` ``OKAY``, ``SLVERR`` and ``DECERR``
     - Every B handshake
   * - ``run_cg``
     - Run length 0, 1, 2 to 8 (short) and 9 or more (long)
     - Every run-table entry on ``load_link``
   * - ``flow_cg``
     - The stall predictor holding (``pred_hold``) and the payload pool at its admission limit
     - Every cycle with either set

The checkpoint manager's bursts share ``record_link`` with the records, so
the record groups skip every beat written while ``CKPT_INFO.WRITING`` is set.
Without that gate the magic word of a checkpoint header reads as a failed
run-formation record.

The phase of a stop is the checkpoint write while ``CKPT_INFO.WRITING`` is
set, the checkpoint load while ``CKPT_INFO.LOADING`` is set, the final burst
once the root has output the job's ``fin`` entry, steady state once the job
has issued an output AW, and the fill before that. The job type is
``cur_opcode``, which stays ``OP_RESUME`` for the whole of a resume. A
request is sampled when it is written, so an abort that a job ignores
because it arrives during the checkpoint write of an earlier preempt still
counts for its phase and kind. The other stop cases reach the final burst and
the checkpoint write only in resumes, so the merge bins of these phases come
from ``ckpt_merge_stops``, and the run-formation bins of the checkpoint write
and the abort from ``rf_stop_edges``. The
pool bin samples ``u_staging.pool_at_limit``, the staging's flag for a chunk
request that waits because admitting it would take the admission count past
the pool. The staging checker prints the number of cycles with the flag set
at the end of every top-level run. ``test-top-pool_split_64b`` set it in
19,680 cycles and ``test-top-pool_free_ecc`` in 91,174 on the design before
the forecast order. On the current design ``test-top-pool_limit_64b`` sets it
in 68,648 cycles and fails unless its own coverage file counts the bin (see
Stress cases).

Results
~~~~~~~

``make coverage`` as a whole has not been run since the cases and the gate
described here were added. The last run of ``.ci/run`` before them (``make
test`` on the coverage build, then ``make coverage-report``) hit 98.21% of the
RTL's lines and 97.94% of its branches, and 163 of the 170 bins. It missed
these seven:

- ``flow_cg.pool_admission_limit``, because the staging had no
  ``pool_at_limit`` yet.
- ``record_cg.error.job_unsupported``, which is now excluded.
- ``record_cg.outcome.runform_aborted`` and
  ``stop_cg.kind_by_type.runform_abort``, because no case aborted a run
  formation.
- ``stop_cg.phase_by_type`` bins ``merge_final``, ``merge_ckpt_write`` and
  ``runform_ckpt_write``. The phase tracker was right, because it sampled the
  same phases in resumes, but no case stopped a merge or a run formation
  there.

Its counts of ``record_cg.outcome`` also include checkpoint beats, which the
record groups sampled until they were gated on ``CKPT_INFO.WRITING``.
``test-top-ckpt_merge_stops`` and ``test-top-rf_stop_edges`` (then drawn
with seed 518) gave ``runform_failed`` 4 and ``merge_aborted`` 2 on the build
without the gate, and 0 and 1 on the gated build, which match their records.
``test-top-rf_desc_align`` on the gated build still gives 12
``runform_failed`` records, so that bin does not rest on checkpoint beats.

On the gated build, ``make coverage-report`` over the counter files of
``test-top-ckpt_merge_stops``, ``test-top-rf_stop_edges`` and
``test-top-rf_desc_align`` alone gave the counts below for the bins that the
last full run missed, other than the pool bin. The line, branch and other
bin figures of that report cover only the three cases, so they do not judge
the target.

.. list-table::
   :header-rows: 1

   * - Bin
     - Count
     - Case
   * - ``stop_cg.phase_by_type.merge_final``
     - 1
     - ``ckpt_merge_stops``
   * - ``stop_cg.phase_by_type.merge_ckpt_write``
     - 1
     - ``ckpt_merge_stops``
   * - ``stop_cg.phase_by_type.runform_ckpt_write``
     - 1
     - ``rf_stop_edges``
   * - ``stop_cg.kind_by_type.runform_abort``
     - 2
     - ``rf_stop_edges`` (the ignored abort and the abort of the last job)
   * - ``record_cg.outcome.runform_aborted``
     - 1
     - ``rf_stop_edges``
   * - ``record_cg.error.job_unsupported``
     - 0, excluded
     - none

Cost
~~~~

The counters cost little next to a second run of the suite. Measured with
``-O0`` C++ builds, the ``tb_top`` build took 235 seconds of CPU with them
and 189 seconds without, and ``merge_2runs`` took 40.4 and 34.4 seconds of
CPU (18% more). ``test-job`` took 134 and 98 seconds of CPU and
``test-out-asm`` 60 and 46 seconds, build and run together, with the default
``-Os`` builds. ``make test`` therefore runs on the coverage build, and the
long performance cases run once.

Formal proofs
-------------

``make formal`` runs every SymbiYosys proof as its own target, side by side
with ``-j``, and prints one verdict per proof with its wall-clock and CPU
time. Every proof but one is bounded model checking to the depth below.
``formal-forecast-once`` is a k-induction proof, which holds without a bound
on the trace. ``formal-tree-settled`` is a cover run, which passes only when
every cover is reached. A proof passes only when SymbiYosys reports ``PASS`` within
``FORMAL_TIMEOUT`` (600 seconds unless you set it), so a counterexample, an
undecided proof, a time-out and a crash all fail it. The verdicts and logs go
to ``build/formal/results/``. ``make formal-tree`` and ``make formal-read``
still run the proofs alone.

.. list-table::
   :header-rows: 1

   * - Target
     - Harness and build
     - Property
     - Engine
     - Depth
   * - ``formal-tree-sorted``
     - ``dv/formal/tree/ibs_tree_formal.sv``, ``LEVELS`` 3, ``DEEP_LEVELS`` 1, ``KEY_W`` 4
     - Output sorted on (key, run), every run in its own order
     - ``abc bmc3``
     - 31
   * - ``formal-tree-conserve``
     - As above
     - Every entry once with its own key, only granted entries, the finished entry after all of them
     - ``abc bmc3``
     - 31
   * - ``formal-tree-fifo``
     - As above
     - No FIFO overflow or empty pop
     - ``abc bmc3``
     - 29
   * - ``formal-tree-shallow``
     - As above
     - No shallow deferral once settled, not reached. No request is decided
       in a settled tree before step 53, so the proof would need a depth of at
       least 54 (known issue).
     - ``abc bmc3``
     - 48
   * - ``formal-tree-shallow_full``
     - As above, with one job of four runs of four keys sent in steps 6 to 9
     - No shallow deferral once settled, first reachable in step 59
     - ``abc bmc3``
     - 62
   * - ``formal-tree-settled``
     - As ``formal-tree-shallow_full``
     - Cover of the settled tree and of a request decided in the shallow cell
       after it, reached in step 59
     - ``smtbmc yices``
     - 62
   * - ``formal-tree-latency``
     - As ``formal-tree-sorted``
     - Root output latency of 3 cycles
     - ``abc bmc3``
     - 35
   * - ``formal-read``
     - ``dv/formal/read/ibs_read_formal.sv``, ``LEVELS`` 2, ``ID_COUNT`` 4
     - No AR presented with an outstanding ARID
     - ``abc bmc3``
     - 24
   * - ``formal-forecast-once``
     - ``dv/formal/forecast/ibs_forecast_formal.sv``, ``LEVELS`` 2, ``KEY_W`` 4
     - No request picked twice or without a raise, a pick's dry flag right, a
       pick without room dry, no dry FIFO overflow, and the invariants that
       carry the induction
     - ``smtbmc yices``
     - unbounded (k-induction of length 12)
   * - ``formal-forecast-live``
     - As above, ``LEVELS`` 3, ``KEY_W`` 2
     - No error, a waiting request picked within 10 quiet cycles
     - ``abc bmc3``
     - 18
   * - ``formal-pool``
     - ``dv/formal/staging/ibs_pool_formal.sv``, ``LINES`` 8
     - No line handed out in use or twice, at most four bursts ahead, four
       free lines offered within 8 cycles, admission within the pool, one
       chunk free for every dry run and offered to it within 8 cycles
     - ``abc bmc3``
     - 12

The tree proofs are described in the merge tree page, the read proof in the
read scheduler page and the forecast and pool proofs in the staging page,
with what each depth reaches and what each proof leaves out. The
``formal-forecast-once`` harness holds only up to ``LEVELS`` 4, and it
assumes that the move queue never overflows, which can happen at its size.

The latest whole run of ``.ci/run`` passed all eleven proofs with
``FORMAL_TIMEOUT=2400`` (see Continuous integration).

The forecast and pool proofs were last run on their own, each through the
verdict target that ``make formal`` uses, with ``FORMAL_TIMEOUT=2400`` and a
load of 26 to 29 on 8 cores from other builds. ``formal-forecast-once`` ran
alone, and the other two ran side by side after it.

.. list-table::
   :header-rows: 1

   * - Command
     - Verdict
     - Wall clock
     - CPU
   * - ``make formal-verdict-formal-forecast-once``
     - pass (k-induction of length 12)
     - 164 s
     - 109 s
   * - ``make formal-verdict-formal-forecast-live``
     - pass (18 steps)
     - 37 s
     - 12 s
   * - ``make formal-verdict-formal-pool``
     - pass (12 steps)
     - 44 s
     - 17 s

The ``fifo`` proof and the proofs and cover run of the settled tree were last
run through their make targets with ``nice``, beside other builds at a load
of 4 to 20 on 8 cores.

.. list-table::
   :header-rows: 1

   * - Command
     - Verdict
     - Wall clock
     - CPU
   * - ``make formal-tree-fifo``
     - pass (29 steps)
     - 159 s
     - 52 s
   * - ``make formal-tree-shallow``
     - pass (48 steps, property not reached)
     - 233 s
     - 166 s
   * - ``make formal-tree-shallow_full``
     - pass (62 steps)
     - 203 s
     - 200 s
   * - ``make formal-tree-settled``
     - pass (both covers in step 59)
     - 94 s
     - 92 s

Mutants
-------

``dv/mutants/table.tsv`` lists 58 deliberate test bugs: one-line faults in
the RTL, each with its old text, new text and the test that must catch it.
Each row is applied to a copy of the RTL and never to the product, and the
table says so in its header. ``scripts/mutants.py draw`` drew 30 lines once
with ``shuf`` from a fixed seed, 15 in control logic and 15 in data paths,
and picked each fault from a fixed operator list. Later draws added rows for
``rtl/runform``, ``rtl/tree`` and ``rtl/ckpt``. Rows whose line was removed,
or that no longer built, left the table, as its rules say. M64, the lane
loop of the integrity checker's one-lane normalizers, left it when the checker
came to use its four-lane normalizer for every entry size.

The row of the lane-write loop in ``rtl/ckpt/ibs_ckpt_queue.sv`` (M43, ``lt-to-le``)
survives ``test-ckpt``. The loop then runs one pass for lane 16, whose writes
fall outside the 16-lane registers. ``make prove-ckpt-lane-loop`` checks the
mutated ``ibs_ckpt_queue`` against the product's with eqy
(``dv/mutants/ckpt_lane_loop.eqy``), with the default parameters that
``ibs_ckpt`` also gives it (``LEVELS`` 12, ``LANES`` 16, ``OWED_W`` 10). It
blackboxes the commit-queue FIFO and the SECDED coders, which are the same in
both designs, and proves every one of the 1,504 partitions of the remaining
logic equal (``sat`` strategy of depth 5, with ``sby`` as the fallback). A
module that is equal for every input leaves the checkpoint manager around it
equal too. The target fails unless eqy reports the designs equivalent. As a
check of the setup, the same run on a copy whose loop stops one lane short
(``lane < LANES - 1``) reported the ``commit_we``, ``commit_line`` and
``commit_offset`` partitions not equivalent. The proof took 104 seconds of CPU
with ``JOBS=2``, where the earlier proof of the whole checkpoint manager, with
6,040 partitions, took 590 seconds. ``dv/mutants/proofs.tsv`` names the
proof, and ``make mutants`` runs it for the row and counts the row as proved,
not waived.

The row of the last-lane loop in ``rtl/read/ibs_read_route.sv`` (M58,
``lt-to-le``) survives ``test-read``. Its extra pass has lane 4, which never
passes the check against the entries per beat (1, 2 or 4), and the slot value
it computes is not read after the loop. ``make prove-read-route-lane-loop``
proves the mutant equal to the product with eqy
(``dv/mutants/read_route_lane_loop.eqy``, default parameters). It blackboxes
the burst-information RAM, the beat FIFO and the SECDED decoder, and proves
all 6,173 partitions of the remaining logic equal with the ``sat`` strategy,
``r2_last_lane`` among them. The target took 30 minutes of wall-clock time
(13 minutes of process time) on a heavily shared machine. Of the
partitions, 3,584 are bits of the per-ID table and its two-stage read and
1,536 are bits of the three beat data outputs. The same proof had 1,754
partitions when the loop sat in ``ibs_read_beats``, and the cause of the
difference has not been looked into. As a check of the setup, the same configuration run by
hand on a copy whose loop stops one lane short (``j < 3``) failed on the
``r2_last_lane`` partition alone and proved the other 6,172, in 14 minutes
of wall-clock time.

The row that keeps ``ibs_job_resume`` from marking its looked-up count line as
held (M60, ``one-to-zero``) is not equivalent. With it, no run ever finds its
line held, so the resume reads the same line again and again and never leaves
``S_VERIFY``. ``test-job`` kills it with resumed merges of 37, 16 and 300
runs. Its checkpoint manager stand-in holds count tables that take the loaded
lines and answer each lookup two cycles later. Every load must carry the committed and arrived counts of
its run from the checkpoint image, and the count-line reads must number
2 x ceil(runs / 16), one per table line in the check walk and again in the load
walk, as the checkpoint document describes the lookup. The testbench stops
with a failure when a resume does not end within its 60,000-cycle limit.
``make mutants`` reports M60 as killed.

The rows of ``rtl/tree/ibs_tree_table.sv``, ``ibs_tree_cell_table.sv`` and
``ibs_tree_store.sv`` that survive (M46, M48 and M50) are proved with the
``equiv_*`` passes of Yosys by the ``prove-tree-*`` targets of ``mk/tree.mk``.
``dv/mutants/proofs.tsv`` lists all five proofs. The two waived rows are M03
and M28, which is the limit of two.

``make mutants`` applies each row to a copy of the tree under
``build/mutants/`` and runs its test there on the coverage build that ``make
test`` uses. The copy compiles through the shared compiler cache described
under Continuous integration, so a row compiles only the generated files that
its line changes. A row counts as killed only when its test fails, which
includes the testbench's cycle watchdog. A build error or a wall-clock time-out
of 30 minutes is not a kill.

A row runs only when its test passes on the unmutated RTL, so a unit's rows
join CI as soon as the tests its rows name pass. ``make mutants`` takes these
verdicts from ``build/results/`` of the last ``make test`` and runs a test
that has no verdict there once, without a mutant, under
``build/mutants/baseline/``. A row whose test fails is reported as held back
and does not fail the target. ``dv/mutants/units.tsv`` maps each RTL path
prefix to the test that its rows run, and ``make mutants-all`` also runs the
held-back rows.

``make mutants`` runs ``JOBS`` rows at a time, each with two build jobs, and a
test run here without a mutant takes one of those places. A row that has a
proof in ``proofs.tsv`` starts at once with its proof, run with ``JOBS`` jobs,
and is not simulated when the proof passes, because a row proved equivalent
cannot fail its test. Only a row whose proof fails goes on to its test. Every
other row starts as soon as its test has a verdict, the rows of the tests that
took longest in ``build/results/`` first. The target prints the CPU time of
each row and of all rows together.

With ``MUTANTS_DEADLINE`` set, the target has that many wall-clock seconds in
all. A row or proof still running at the deadline is stopped with its
simulators, and a row not started by then is reported as ``out-of-time``. Both
fail the target, as a time-out of a single row does.

To run some rows only, you name them in ``MUTANTS_ROWS`` or give a path prefix
in ``MUTANTS_ONLY``, for example ``make mutants MUTANTS_ROWS=M58,M60``. The
proof of a surviving row runs with ``BUILD=build``, because the ``.eqy`` and
``.ys`` files read the mutated copy from ``build/``.

``make mutants-check`` (part of ``make lint``) runs ``scripts/mutants.py
check``. It fails when the line of a row is gone from its file or no longer
unique, when the named operator does not turn the old text into the new one,
when a row's file has no unit in ``units.tsv`` or its test is not a make
target, when ``proofs.tsv`` names a row that is not in the table, and when
more than two rows are waived. A row whose line has moved is reported with its
new line number and does not fail, because ``make mutants`` follows it there.

A later draw adds rows and never changes or removes one. To add two rows to
each unit, one in control logic and one in a data path, on lines that no row
holds yet, you run

::

   python3 scripts/mutants.py draw --per-unit 2 \
     --units rtl/keynorm/,rtl/staging/,rtl/read/,rtl/job/,rtl/csr/,rtl/out/,rtl/tree/,rtl/runform/,rtl/ckpt/

Each unit's lines are drawn with ``shuf`` from a seed made of ``--seed``, the
prefix and the class, so the same command on the same RTL draws the same
lines. ``--table`` writes to another file, which you can use to try a draw
without touching the committed table. The new rows must then be committed
before any of them is run.

Continuous integration
----------------------

``.ci/run`` installs what the image may lack (``make``, ``coreutils``,
``util-linux``, ``git``, ``perl``, ``g++`` and ``ccache`` with ``apt-get``
after an ``apt-get update``, NumPy with ``pip``), then fails at once if any
tool it calls is still missing, the EDA tools of the machine image included.
It sets ``HOME`` to ``/tmp/ibs-ci-home`` when it is empty. It then starts
every step at once and sizes the jobs from ``nproc``:

.. list-table::
   :header-rows: 1

   * - Step
     - Priority
     - Jobs on 8 cores
     - Jobs on 2 cores
   * - ``make test COVERAGE=1``, then ``make coverage-report``
     - normal
     - 8
     - 2
   * - ``make lint``, ``make elab``
     - normal
     - 2 each
     - 2 each
   * - ``make formal FORMAL_TIMEOUT=2400``
     - ``nice`` 5
     - 6
     - 2
   * - ``make mutants MUTANTS_WAIT=5400 MUTANTS_TIMEOUT=3600 MUTANTS_DEADLINE=6800``
     - ``nice`` 10
     - 4 rows of 2 build jobs
     - 2 rows of 2 build jobs

Every step runs even when another one failed, and the script fails when any
of them did and names them. The proofs and the mutant rows run on the cores
that the tests leave idle, which is why CI gives a proof 2,400 seconds rather
than 600 and a row an hour rather than 30 minutes. A proof or a row that runs
out of its time still fails. On 2 cores the tests leave almost nothing idle,
so most rows run after the tests, two at a time to keep both cores busy.

CI stops at 7,200 seconds. To keep the verdicts within that limit, lint,
elaboration, the proofs and the mutant rows are stopped 6,900 seconds after
the start and then fail, and ``make mutants`` stops its own rows at 6,800
seconds, so that its report names every row that did not finish. The tests
have no such limit, because the cycle watchdog of every bench ends a
simulation that hangs.

At the end the script prints the hit count of the compiler cache and the CPU
time of every step, user and system time of all its processes together, then
the wall-clock and CPU time of the whole run. ``make test``, ``make formal``
and the other summaries add up the CPU time of their targets, and every
``build/results/<target>.time`` file holds the wall-clock, user and system
time of one target.

Shared builds
~~~~~~~~~~~~~

The tests run on the coverage build, so ``make coverage-report`` needs no
second run. Every Verilator build compiles through ccache (``OBJCACHE``) into
``build/ccache``, and Verilator writes one object per generated file
(``--output-groups 0``). Grouped files would depend on ``JOBS`` and would
change as a whole whenever one of their parts changed. A mutant row builds
its bench in a copy of the tree with the options of ``make test``, so it
compiles only the generated files that its line changes and takes the rest
from the cache. The Verilator run-time objects are shared by every bench in
the same way.

Targets that run the same bench build it once, in one folder and under a
lock. The tree tests share one build for each of ``LEVELS`` 3, 8 and 12 and
one for 4-bit keys, and ``test-forecast`` and ``test-forecast-rate``
share the ``LEVELS`` 8 and 12 builds of the forecast bench.

The cache is keyed on the file contents, the compiler options and the
locale, never on the results of a test, so a row still builds and runs its own
mutated design. With no locale set, Python sets ``LC_CTYPE`` for the processes
that it starts, and the mutant rows would miss every object that their tests
compiled. ``.ci/run`` therefore sets ``LC_ALL=C.UTF-8`` for every step.
ccache rewrites absolute paths below the tree to relative ones
(``CCACHE_BASEDIR``), because each copy lies at its own path. Without ccache
installed, the Makefile compiles every object itself.

Compiler optimization
~~~~~~~~~~~~~~~~~~~~~

Most unit benches simulate for a second or less and spend nearly all their
CPU time in the C++ compiler, largely on the initial process of the
testbench, which Verilator emits as one function of up to 116,000 lines.
These benches, and the tree bench at ``LEVELS`` 3 and 8, are built with
``VERILATOR_QUICK``, which compiles the generated code with ``-O0`` instead of
the default ``-Os`` of ``VERILATOR_SIM``. The optimization level changes only
the speed of the simulator. Every target below printed the same log and wrote
the same coverage file at both levels, with the same verdicts, check counts
and cycle counts.

The figures are user and system time of the target as
``build/results/<target>.time`` gives it, build and run together, measured
with ``make JOBS=2 SIM_JOBS=2 COVERAGE=1`` on the shared 8-core machine at a
load of 9 to 15. Each build found the Verilator run-time objects in the cache.
The ``-O0`` builds also found there the slow objects, which are compiled
without optimization at both levels, so their figures add the time of
compiling those objects again without the cache.

.. list-table::
   :header-rows: 1

   * - Make target
     - CPU seconds with ``-Os``
     - CPU seconds with ``-O0``
     - Simulation, seconds with ``-Os`` and ``-O0``
   * - ``test-tree-l8``
     - 360.7
     - 65.9
     - 0.6 and 4.0
   * - ``test-staging``
     - 286.5
     - 236.5
     - 10.2 and 63.7
   * - ``test-write-mgr``
     - 227.9
     - 63.9
     - 0.3 and 0.9
   * - ``test-tree-basic``
     - 205.5
     - 96.6
     -
   * - ``test-integrity``
     - 153.3
     - 120.9
     - 5.7 and 30.8
   * - ``test-keynorm``
     - 88.0
     - 41.8
     - 0.2 and 0.8
   * - ``test-ram-tile``
     - 86.9
     - 30.0
     - 0.1 and 0.5
   * - ``test-job``
     - 83.5
     - 54.7
     - 0.3 and 1.8
   * - ``test-ckpt``
     - 50.2
     - 32.3
     - 0.3 and 1.3
   * - ``test-run-former-macros``
     - 50.1
     - 35.1
     - 1.3 and 3.4
   * - ``test-csr``
     - 44.7
     - 24.7
     - below 0.1
   * - ``test-out-asm``
     - 44.3
     - 36.1
     - 0.4 and 3.4
   * - Together
     - 1,681.6
     - 838.5
     -

The other tree targets run the ``LEVELS`` 8 build too, and their runs on it
(``table``, ``abort``, ``backpressure``, ``ecc`` and ``local``) took 6.1
seconds of simulation at ``-Os`` and 38.8 seconds at ``-O0``. The ``LEVELS``
12 build keeps ``-Os``.

The top-level bench runs about 6,000 CPU seconds of simulations in ``make
test``, so it is built with ``-O2`` (``VERILATOR_LONG``). It simulates about
15% faster than with ``-Os`` and compiles faster as well. The eight cases
below gave the same logs and the same coverage files at both levels. Each
build started with an empty cache, and the cases ran one or two at a time on
the same machine.

.. list-table::
   :header-rows: 1

   * - Make target
     - CPU seconds with ``-Os``
     - CPU seconds with ``-O2``
   * - ``make tb-build`` (``build-top``)
     - 904.6
     - 617.3
   * - ``test-top-types_64b``
     - 47.4
     - 40.6
   * - ``test-top-types_16b``
     - 45.6
     - 37.6
   * - ``test-top-ckpt_codes_out``
     - 31.3
     - 26.3
   * - ``test-top-wr_bresp_err``
     - 23.7
     - 20.4
   * - ``test-top-ckpt_edges``
     - 21.5
     - 18.4
   * - ``test-top-resume_walk_abort``
     - 18.6
     - 16.0
   * - ``test-top-merge_4096runs``
     - 8.1
     - 7.2
   * - ``test-top-two_jobs``
     - 7.1
     - 6.2
   * - The eight cases together
     - 203.5
     - 172.8

The tree bench at ``LEVELS`` 12 and the read scheduler, run former and
forecast benches keep ``-Os``. A new unit bench should use ``VERILATOR_QUICK`` when its simulation takes a few
seconds at most, and ``VERILATOR_LONG`` only when you have measured that its
runs take most of its time.

Order of the tests
~~~~~~~~~~~~~~~~~~

``make test`` first builds the top-level bench and writes the generated cases
of ``TEST_CASES``. The unit tests that the rows of
``dv/mutants/table.tsv`` name run in the same step, so that ``make mutants``
finds their verdicts early and never has to run one of them again without a
mutant. Each build of this step compiles with two processes (``SIM_JOBS=2``),
which keeps the memory of the parallel builds in bounds. A second step then
starts the targets of ``TEST_FIRST`` in their order, longest first, and after
them the rest of ``TEST_TARGETS``. Make puts a goal whose prerequisites are still
being made behind every goal after it, so without the first step the long
top-level cases would start last and end the run alone. If you add a long
test, you add it to ``TEST_FIRST`` as well as to ``TEST_TARGETS``, and a
target that writes its cases to ``TEST_CASES``.

Where the time goes
~~~~~~~~~~~~~~~~~~~

``make test`` runs 207 targets. They make 26 distinct Verilator builds, the
top-level bench and 25 unit benches, and run 170 top-level simulations on the
top-level bench. ``make mutants`` proves 5 rows and simulates the other 61,
which name 16 tests. The figures below give CPU time, user and system time of
every process of the target together, measured with ``JOBS=2`` on a shared
8-core machine with a load of 20 to 39. Wall-clock times on that machine were
two to four times the CPU time and mean little. The rows marked rehearsal
come from a run of ``.ci/run`` in a fresh clone on two of those cores
(``taskset -c 0,1``), which records the time of every target in
``build/results/<target>.time``.

.. list-table::
   :header-rows: 1

   * - Part
     - Make target
     - CPU seconds
     - Source
   * - Top-level bench build with counters, cold cache, two compiler processes
     - ``make tb-build`` (``build-top``)
     - 884
     - rehearsal
   * - Longest top-level simulation, 253,952 entries
     - ``make test-top-perf-64b``
     - 120
     - measured
   * - Short top-level simulation
     - ``make test-top-merge_2runs``
     - 4.0
     - measured
   * - Unit bench build and run, no compiler cache, of which 0.4 s simulate
     - ``make test-ckpt``
     - 87
     - measured
   * - Same with ``SIM_MAKEFLAGS=OPT_FAST=-O1``
     - ``make test-ckpt``
     - 76
     - measured
   * - Same without precompiled headers
     - ``make test-ckpt SIM_MAKEFLAGS="VK_PCH_I_FAST= VK_PCH_I_SLOW="``
     - 151
     - measured
   * - Unit tests with the compiler cache
     - ``make test-ckpt``, ``test-run-former``, ``test-tree-l12``
     - 75, 165, 582 (of which 1, 6 and 10 s simulate)
     - rehearsal
   * - Unit tests with the compiler cache
     - ``make test-csr``, ``test-forecast-parity``, ``test-forecast``, ``test-job``, ``test-out-asm``, ``test-read``
     - 59, 42, 96, 82, 55, 134
     - rehearsal
   * - Unit tests with the compiler cache, of which 1.2, 0.3 and 0.2 s simulate
     - ``make test-staging``, ``test-write-mgr``, ``test-keynorm``
     - 386, 312, 114
     - rehearsal
   * - Tree bench at ``LEVELS`` 8, cold cache
     - ``make test-tree-l8``
     - 488 (of which 1 s simulates)
     - measured
   * - Case generators, two at a time
     - ``make cases-large cases-future cases-runform cases-runform-large cases-pool cases-errors cases-fcst cases-stress``, pool performance case
     - 102
     - measured
   * - Lint and elaboration
     - ``make lint``, ``make elab``
     - 64, 84
     - rehearsal
   * - Proofs
     - ``make formal-tree-sorted``, ``formal-tree-fifo``, ``formal-pool``, all eight with ``make formal``
     - 41, 96, 2.3, 447
     - rehearsal
   * - Mutant row after its test, objects in the cache
     - ``make mutants MUTANTS_ROWS=M44`` (M39 and M40 alike)
     - 9 to 11
     - measured
   * - Same rows with no locale set, as CI had it before ``LC_ALL`` was fixed
     - ``make mutants MUTANTS_ROWS=M39,M40`` under ``env -i``
     - 87 and 91
     - measured
   * - Rows of the run former, the checkpoint manager and the ``LEVELS`` 12 tree, first rows of each test with no locale set
     - ``make mutants``
     - 45 to 121, 72, 503 and 506
     - rehearsal
   * - The same rows after the first ones
     - ``make mutants``
     - 25 to 32, 8 to 12, 59 and 70
     - rehearsal
   * - Equivalence proof of M43, whole checkpoint manager and commit queue alone
     - ``make prove-ckpt-lane-loop``
     - 590 and 104
     - measured
   * - Equivalence proof of M58
     - ``make prove-read-beats-lane-loop``
     - 663
     - rehearsal
   * - Equivalence proofs of M46, M48 and M50
     - ``make prove-tree-table-forward-reset``, ``prove-tree-cell-table-loop``, ``prove-tree-store-loop``
     - 0 to 2 each
     - rehearsal

With ``LC_ALL`` set, a row of the checkpoint manager takes 9 seconds instead
of 72, and a row of the ``LEVELS`` 12 tree about 60 instead of 500.

Expected time
~~~~~~~~~~~~~

The work of one ``.ci/run`` adds up to about 13,300 CPU seconds (222
core-minutes), estimated from the figures above. The estimate is rough, and
high, since every figure was taken on a loaded machine, where the same work
takes more CPU time than on an idle one. The top-level bench build (``make
tb-build``), for example, took 884 seconds in the rehearsal and 565 seconds in
an earlier measurement on a less loaded machine. The whole run has not been
timed alone.

.. list-table::
   :header-rows: 1

   * - Part
     - CPU seconds
     - Basis
   * - Top-level bench build
     - 880
     - measured
   * - Case generators
     - 100
     - measured
   * - 37 unit and model targets
     - 4,100
     - 12 measured in the rehearsal at 42 to 582 s (2,100 s together) and ``test-tree-l8`` at 488 s, the other 8 benches taken at 150 s each, tree simulations and model checks at 350 s
   * - 170 top-level simulations
     - 4,600
     - 7 long cases at about 115 s, 4 checkpoint cases at 70 s, 90 cases of 4,096 runs at 35 s and 69 small cases at 5 s, from ``test-top-perf-64b`` and ``test-top-merge_2runs`` measured and the earlier figures of the others
   * - Lint, elaboration, coverage report
     - 160
     - lint and elaboration measured, the report taken at 10 s
   * - Proofs
     - 1,100
     - ``make formal`` took 447 s in the rehearsal, where ``formal-forecast-once`` found little idle CPU. That proof stops after 900 seconds of wall-clock time, so its CPU time grows with the cores it finds idle, up to 1,800 s for its two engines, here taken at 700 s.
   * - Equivalence proofs of the 5 proved rows
     - 1,500
     - measured, with ``prove-read-route-lane-loop`` at 780 s after the beat path moved into ``ibs_read_route``
   * - 61 simulated mutant rows
     - 1,600
     - measured rows at 9 to 70 s, taken at 25 s each, and the waived rows M03 and M28 at their whole tests

Before these changes the same work carried about 2,300 CPU seconds more:
every first row of a test compiled its bench again (about 1,500 s), the five
proved rows first ran their tests (about 200 s), the proof of M43 took 490 s
more, and ``test-forecast-rate`` compiled two benches that ``test-forecast``
also builds.

On 8 cores the estimate is about 28 minutes with every core busy. On 2 cores
it is about 111 minutes, below the 120 minutes of CI but with little margin,
so the next savings should come from the longest parts: the unit bench builds
(582 s and 488 s for the tree at ``LEVELS`` 12 and 8, 386 s for the staging
buffer and 312 s for the write manager, nearly all of it compiling), the proof
of M58 (663 s) and
the 16- and 32-byte rate cases of 253,952 entries each.

The latest whole run of ``.ci/run``, in a fresh clone of commit ``3f686c9``
with an empty ``HOME`` and ``CI=true`` on 8 cores, alone on the machine,
passed in 2,034 seconds with 15,159 CPU seconds (252 core-minutes), as the
script printed, with the C++ optimization levels below. ``make test`` ran 289
targets: 284 passed and the listed known issues
``test-top-fcst_equal_64b``, ``test-top-fcst_presorted_64b``,
``test-tree-local-rate``, ``test-top-resume_part_chunk_l12`` and
``test-top-l8-resume_part_chunk_l8`` failed. Lint, elaboration and all eleven
proofs passed, ``make coverage-report`` gave 98.39% of lines, 97.80% of
branches and 169 of 170 cover points, and ``make mutants`` gave 59 rows
killed and 5 proved, with M03 and M28 waived. The build folder took 26 GB of
disk, of which about 17 GB are the bench copies of the mutant rows, which
stay after their verdicts. The CPU time is above the 240 core-minutes that a
2-core machine gives in the 120 minutes of CI, so the run has not been shown
to fit on 2 cores. Earlier whole runs took 257 core-minutes with 261 targets,
224 core-minutes with 243 targets and 254 core-minutes with the ``-Os``
builds and 225 targets.

Before the run of 224 core-minutes, the new levels were estimated to save
2,100 CPU seconds of the earlier run, scaled from the measurements of Compiler
optimization. The ten unit targets now built at ``-O0`` took 1,455 s in the
run, and at the measured 61% they would take about 880 s. ``test-tree-l8`` and
``test-tree-basic`` took 591 s, and at the measured 29% they would take about
200 s with the longer runs of the other tree targets. The top-level bench
build took 785 s and the 187 top-level simulations 6,076 s, which at ``-O2``
would be about 540 s and 5,160 s. That brings the run to about 13,150 CPU
seconds (219 core-minutes). This is still too close to the 240 core-minutes
that 2 cores give in the 120 minutes of CI to leave room for the installs and
the serial start. That whole run, with 18 more targets and a second top-level
bench, took 224 core-minutes.

The mutant rows of the benches now built at ``-O0`` compile less and
simulate longer. After ``make test-ckpt test-staging``, ``make mutants
MUTANTS_ROWS=M39,M55`` took 8 and 20 CPU seconds with ``-Os`` and 10 and 27
seconds with ``-O0``, and both rows were killed at both levels, so the 30 rows
of the ten unit tests may take about 100 seconds more in all. The 14 rows of
the tree tests at ``LEVELS`` 3 and 8 have not been timed at ``-O0``.

The largest parts left are the top-level simulations (about 5,160 s), ``make
mutants`` (3,224 s, of which 285 s for M01 of ``test-tree-l8`` and 466 s for
M78 of ``test-tree-table``, and the proof of M58, which took 663 s in the
rehearsal), the tree bench build at ``LEVELS`` 12 (about 550 s, nearly all
compiling) and ``make formal`` (1,079 s).

The last whole run of ``.ci/run`` before these changes, in a fresh clone with
an empty ``HOME`` and ``CI=true`` alone on 8 cores, passed in 1,868 seconds.
``make test`` passed 203 targets, and the four listed known issues failed.
Coverage reached 98.40% of lines and 97.82% of branches. Seven proofs passed
and ``formal-forecast-once`` was undecided after its 900 seconds, as listed.
Of the mutant rows 59 were killed and 5 proved, with M03 and M28 waived. The
load stayed near 8 for most of the run, so it used about 250 core-minutes,
which is more than 2 cores give in the 120 minutes of CI.

Payload pool cases
------------------

``dv/model/gen_pool_cases.py`` writes the top-level cases for the pooled
payload staging into ``<build>/cases-pool``, because each holds up to 4,096
runs, and ``make cases-pool`` regenerates them. Each case runs through the
top-level testbench as ``test-top-<case>``, and ``test-model`` cross-checks
every one against NumPy's stable sort. A job that completes good also shows
that every payload line came back, because a missing or extra line ends the
job with ``LINE_LOST``.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks
   * - ``pool_equal_16b``, ``_32b``, ``_64b``
     - Every key equal across 4,096 runs. Runs 0 to 4,087 hold 1 to 4 entries,
       the last 8 runs 48 entries each.
     - Output and records from the model. Rate over the last 384 entries,
       the last eight runs (``MEASURE ..._tail_rate``).
   * - ``pool_presorted_16b``, ``_32b``, ``_64b``
     - Disjoint presorted runs, with the same lengths
     - As for ``pool_equal``
   * - ``pool_split_16b``, ``_32b``, ``_64b``
     - 4,096 runs of 8 entries, a random half of the runs with every key above
       every key of the other half
     - Output and records, rate reported without a verdict
   * - ``pool_len1_len5_16b``, ``_32b``, ``_64b``
     - 4,096 runs of length 1, then a second job of 4,096 runs of length 5
     - Output and records of both jobs
   * - ``pool_resume_16b``, ``_32b``, ``_64b``
     - Resume of 4,096 runs of 5 to 9 entries from a checkpoint that the model
       wrote in the middle of the output, most runs starting mid-chunk
     - Output bytes and totals of the uninterrupted job
   * - ``pool_resume_seed_16b``, ``_32b``, ``_64b``
     - Resume of 4,096 runs of 5 entries with 4 committed in every run, so
       every run fetches entry 3 as its seed and merges entry 4 alone. The
       keys of entries 0 to 3 lie below every entry 4.
     - As for ``pool_resume``
   * - ``pool_offsets_pay``, ``_16b``, ``_64b``
     - Double-bit payload error in entry 21 of run 1000 in the fresh job and in
       entry 38 of run 3000 in the resumed job, 32-byte entries unless named
     - ``PAY_ECC`` with the run and offset of the plan, then a good resume
   * - ``pool_offsets_order``, ``_16b``
     - Raised key of an output line's first entry in the fresh and in the
       resumed job, 32-byte entries unless named. A 64-byte line holds one
       entry, so there is no 64-byte case.
     - ``OUT_ORDER`` with the run and offset of the next entry in the model's
       order, then a good resume
   * - ``pool_tag_flip``, ``_16b``, ``_64b``
     - A line bit of the payload tag flipped in a stored cell 2 entry, fresh
       and resumed, 32-byte entries unless named
     - ``TREE_PARITY`` with the run and key slot position of the entry
   * - ``pool_free_ecc``
     - Two bits, then one bit, flipped in a recycled free-line list word
     - ``FREE_ECC`` in the first job, a good resume after the corrected error,
       ``FREE_CORR`` = 1
   * - ``pool_free_ecc_16b``, ``_32b``
     - Two bits flipped in the free-line list word written by return 4,000,
       in a job of about 44,000 lines of 16- or 32-byte entries
     - ``FREE_ECC`` with run 0 and offset 0 and a checkpoint, then a good
       resume, ``FREE_CORR`` = 0
   * - ``pool_free_corr_16b``, ``_32b``
     - One bit flipped in the word written by return 2,000, with the same
       sizes
     - Good completion, ``FREE_CORR`` = 1
   * - ``pool_slverr_16b``, ``_32b``, ``_64b``
     - ``SLVERR`` on two attempts of chunk 3 of run 2345, whose burst holds 1,
       2 or 4 payload lines
     - Good completion and ``RD_RETRY`` = 2
   * - ``pool_abort_fill``, ``_16b``, ``_32b``
     - Abort of a 4,096-run job during the fill, after 6,000 read beats of
       64-byte entries, 4,000 of 32-byte or 2,500 of 16-byte entries
     - At least 16 read bursts in flight at the abort, aborted record and
       checkpoint, then a good resume
   * - ``pool_stale_late``
     - A burst of job 0 answers 30,000 cycles after its AR, past the 20,000-cycle
       timeout, while job 1 of 4,096 runs fills
     - ``RD_TIMEOUT`` for job 0 and a correct job 1. Every late beat is taken
       after job 1's first AR into its run data and before the AW of its
       record (``late_window``), and counted in ``RD_STRAY``.

The drain cases give a verdict only below 0.012 entries per cycle, which lies
between the limit of 8 entries per round trip that ``doc/staging.rst`` derives
(0.014733 at 64 bytes) and the 0.008 of a run that is refilled only once it
has run dry.

``test-top-perf-32b`` runs the 32-byte rate case (4,096 runs of 62 random
8-byte keys, 253,952 entries) against 0.99 in the same way as
``test-top-perf-64b``.

The rates below were measured by ``make test-top-perf-32b`` and
``make test-top-merge_disjoint``.

.. list-table::
   :header-rows: 1

   * - Target
     - Rate (entries per cycle)
   * - ``test-top-perf-32b``
     - 0.9980 over the steady-state window against 0.99, first write at 21,516 cycles
   * - ``test-top-merge_disjoint``
     - 0.0202 over the output window

The free-line list cases plant at ``u_staging.u_pool.u_list``, the path that
``doc/staging.rst`` gives. ``pool_free_ecc`` flips two bits of the word written
after 4,000 returned lines in the first job and one bit after 2,000 in the
resumed job, and both jobs hold enough entries to read those words back. A
list word is read only after the job has spent the 32,768 fresh lines, so the
generator rejects a 16- or 32-byte case whose runs take fewer than 32,768
lines plus the planted return plus 1,000. A run takes one line for every beat
that carries an entry, so its length is divided by 4 or 2 and rounded up.
The four 16- and 32-byte cases are written with the other pool cases by
``make cases-pool``, and ``make test-top-faults`` runs them with the two
count-table cases, one simulation at a time.

Forecast order cases
--------------------

``dv/model/gen_fcst_cases.py`` writes the cases for the forecast request order
into ``<build>/cases-fcst``, and ``make cases-fcst`` regenerates them. Every
case has 64-byte entries and a 500-cycle read latency. Each runs through the
top-level testbench as ``test-top-<case>``, and ``test-model-fcst``
cross-checks every one against NumPy's stable sort. ``make test-fcst`` runs
them one after another and prints the summary. Every job is checked against
the model's output and records, and a job that completes good has returned
every payload line, because a missing one ends the job with ``LINE_LOST``.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks
   * - ``fcst_random_200``
     - 200 runs of 350 to 450 random 8-byte keys, 79,877 entries
     - Output and record. Window and whole-output rates are reported with no
       target (design review F3).
   * - ``fcst_random_64``
     - 64 runs of 875 to 1,125 random 8-byte keys, 65,507 entries
     - As for ``fcst_random_200`` (F2)
   * - ``fcst_equal_64b``
     - Every key equal across 4,096 runs. Runs 0 to 4,089 hold 1 to 4
       entries, the last 6 runs 96 entries each.
     - Output and record. The rate over the last 576 entries, where the root
       takes one run at a time, must reach the limit for a run drained alone,
       8 entries per round trip of 543 cycles (0.014733 entries per cycle),
       which ``doc/staging.rst`` derives stage by stage (F2).
   * - ``fcst_presorted_64b``
     - Presorted disjoint runs with the same lengths
     - As for ``fcst_equal_64b``
   * - ``fcst_abort_fill``, ``fcst_preempt_fill``
     - 4,096 runs of 12 to 20 random keys. The command is written once 6,000
       read beats have landed and all 128 read IDs are taken, during the
       initial fill.
     - Aborted or preempted record and checkpoint, then a good resume with the
       output of the uninterrupted job
   * - ``fcst_abort_steady``, ``fcst_preempt_steady``
     - As above, with the command written once half of the run data has been
       read and all 128 read IDs are taken
     - As above
   * - ``fcst_reset_fill``, ``fcst_reset_steady``
     - As above, with a reset instead of a command
     - The same merge from the start after the reset, with the model's output
       and record
   * - ``fcst_slverr_x1``, ``fcst_slverr_x2``
     - ``SLVERR`` on one and on two attempts of chunk 4 of run 1,717 (40
       entries), among 4,096 runs of 12 to 20 random keys
     - At least 120 read bursts outstanding at the burst's first AR, good
       completion and ``RD_RETRY`` = 1 or 2
   * - ``fcst_node_parity``
     - 4,096 runs of 12 to 20 random keys, with runs 1,717, 1,749 and 1,765 of
       200 entries and run 1,733 of one. From 30% of the output on, a key bit
       of the level-1 forecast node word over runs 1,717 and 1,733 is flipped
       after every write that names run 1,717 as the winner.
     - ``FCST_PARITY`` (unit 3) naming run 1,717 with a checkpoint, then a
       good resume

The node word is planted at ``u_staging.u_forecast.u_core`` and the path within it
that ``doc/staging.rst`` gives under Planting faults for the forecast tree. A
write from the pair's own replays replaces the flipped word, so the bench
flips each new word again until a replay from the sibling pair (runs 1,749
and 1,765) reads one. The bench compiles the plant only when
``rtl/staging/ibs_staging_raise.sv`` exists (``TB_FCST_PLANT``), and the case
fails on a design without it.

With the forecast tree the read scheduler keeps up to four picked bursts in
its pick-ahead while it waits for an ID, so the stop cases are meant to stop
with bursts picked and not yet issued. The testbench cannot see the
pick-ahead from the ports, and it checks only that all 128 IDs are taken at
the command.

The figures below come from the targets named, run one at a time on seed 1.
The first column is the design with the earlier request order (recent
requests first, then fewer staged keys), the second the design with the
forecast tree and the pick-ahead of four.

.. list-table::
   :header-rows: 1

   * - Target
     - Earlier request order
     - Forecast tree
   * - ``test-top-fcst_random_200``
     - Passes. 0.7763 entries per cycle over the steady-state window, 0.7781
       over the whole output.
     - Passes. 0.7587 over the window, 0.7608 over the whole output.
   * - ``test-top-fcst_random_64``
     - Passes. 0.2812 over the window, 0.2827 over the whole output.
     - Passes. 0.2733 over the window, 0.2747 over the whole output.
   * - ``test-top-fcst_equal_64b``
     - 0.0152 over the last 576 entries.
     - Fails. 0.0147 against the derived 0.014733 (known issue).
   * - ``test-top-fcst_presorted_64b``
     - 0.0152 over the last 576 entries.
     - Fails. 0.0147 against the derived 0.014733 (known issue).
   * - ``test-top-fcst_abort_fill``, ``_preempt_fill``, ``_reset_fill``
     - Pass. The command came in cycle 10,563 with 128 reads outstanding and
       no output written.
     - Pass, with the command in the same cycle.
   * - ``test-top-fcst_abort_steady``, ``_preempt_steady``, ``_reset_steady``
     - Pass. The command came in cycle 38,323 to 38,350 with 128 reads and 13
       output bursts outstanding.
     - Pass, in the same cycles, with 12 or 13 output bursts outstanding.
   * - ``test-top-fcst_slverr_x1``, ``_x2``
     - Pass. 127 reads were outstanding at the first AR of the failing burst,
       after 15,939 and 10,668 output beats.
     - Pass, with 127 reads outstanding at the first AR.
   * - ``test-top-fcst_node_parity``
     - Fails, because the bench has no forecast tree to plant (known issue).
     - Passes. The first flip came 892 cycles after the plant was armed, and
       ``FCST_PARITY`` with run 1,717 followed after the second flip.

With the forecast tree the last 576 root entries of ``fcst_equal_64b`` take
39,164 cycles on the current design (``make trace-top-fcst_equal_64b``),
which is 8 entries per 544 cycles. ``make trace-top-fcst_equal_64b`` and
``trace-top-fcst_presorted_64b`` trace the round trip of the drained runs
stage by stage. The keys of a chunk reach the leaf 562 cycles after the free
that raised its request, against 543 from the stated counts, and the 19
cycles more are in the read scheduler (``doc/staging.rst``, Run drained
alone). Both trace targets fail, because the key slot write stage takes 12
cycles against its stated 2 while the keys wait for the chunk event.

In ``test-top-fcst_random_64`` the 64 runs sit on leaves 0 to 63, under one
channel of cell 6. The root was held by the stall predictor in 33% of the
window with the earlier order and 32% with the forecast tree, and it waited on
an empty leaf with its refill in flight in 35% and 37%
(``dv/checkers/ibs_perf_chk.sv``). No cycle had every read ID taken. The
holds fit the limit of cells 6 and 7 that ``test-tree-deep-rate`` measures for
keys under one deep channel, which has not been confirmed by a probe.

Stress cases
------------

``dv/model/gen_stress_cases.py`` writes two groups of cases. The read-port
cases hold 512 or 1,024 runs and are committed in ``dv/tests/cases``, so each
runs as ``test-top-<case>`` like the other committed cases. The pool cases
hold 4,096 runs and are written into ``<build>/cases-stress`` by ``make
cases-stress``. ``test-model-stress`` regenerates the committed cases, compares
them with the files, and cross-checks every stress case against NumPy's stable
sort. ``make test-stress`` runs the eleven simulations one after another and
prints the summary. Every case checks the output bytes, the records and the
counters against the model, and a job that completes good has returned every
payload line.

.. list-table::
   :header-rows: 1

   * - Case
     - Stimulus
     - Checks
   * - ``pool_limit_64b``
     - 4,096 runs. Even runs hold 16 to 24 entries and odd runs 5 to 8, and
       every key of an even run lies below every key of an odd run. 500-cycle
       read latency, and output W beats accepted in 25% of cycles.
     - ``flow_cg.pool_admission_limit.at_limit`` counted in the run's own
       coverage file (``scripts/cover_hit.py``). The target fails when the
       bench is built with ``COVERAGE=0``.
   * - ``pool_limit_16b``, ``_32b``
     - The same stimulus with 16- and 32-byte entries
     - Output and record only
   * - ``rd_ids_all_16b``, ``_64b``
     - 1,024 runs of 1 to 12 entries, 500-cycle latency
     - All 128 IDs in flight at once, and at least 100 AR handshakes on an ID
       in the cycle after its ``RLAST``
   * - ``rd_interleave_16b``, ``_64b``
     - 512 runs of 1 to 24 entries, each burst answered 100 to 400 cycles
       after its AR, a random ready burst for every beat, 10% read gaps
     - All 128 IDs in flight, at least 500 bursts completing ahead of an older
       one, 5 next-cycle reuses, and at 64 bytes 200 interleaved beats
   * - ``rd_fast_reuse_16b``, ``_64b``
     - 512 runs of 1 to 16 entries, every burst answered in the cycle after
       its AR, a random ready burst for every beat, ``ARREADY`` high in 60% of
       cycles
     - At least one burst completing ahead of an older one
   * - ``rd_retry_mid_16b``, ``_64b``
     - 512 runs of 5 to 20 entries. ``SLVERR`` on six chunk bursts after each
       run's first (chunks 2 and 3 of one run among them), once or twice each,
       on beat 1 or 2 of a 64-byte burst. 200 to 400 cycles of latency and a
       random ready burst for every beat.
     - ``RD_SLVERR`` = ``RD_RETRY`` = 9, and at least 200 bursts completing
       ahead of an older one

The read scheduler keeps a free ID ready one cycle ahead, so an ID that
returns is presented again in the next cycle only while every ID is taken.
The read cases therefore ask for next-cycle reuse only where they also ask
for all 128 IDs in flight.

The admission count can pass the pool only with 64-byte entries. Every run is
charged at most two chunks of L lines, so the count stays at or below
E + 2 x L x 4,096, which is 18,016 lines at 16 bytes and 26,208 at 32 bytes,
both below the 32,768 of the pool. The 16- and 32-byte pool cases therefore
check the output under the same stimulus and cannot reach the cover point. At
64 bytes the limit is passed once about 1,640 runs hold a second chunk beside
their first. The split keys keep the odd runs out of the tree fill and the
output until every even run is done, so their two chunks stay charged in full
while the slowed output leaves read slots for their second chunks. Two
earlier versions of the case, with the same slowed output, had the flag set in
0 cycles: one with random keys (even runs of 9 to 20 entries, odd runs of 1
to 4), and one with the split keys but even runs of 5 to 12 entries and odd
runs of 9 to 20. The likely reason, reasoned and not traced, is that the tree
fill and the output finished most short runs before the long runs held two
chunks, which took the short runs' charges back.

The figures below come from ``make -j2 JOBS=2 test-top-<case>``, run two at a
time on seed 1. All eleven simulations pass.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
     - Figures
   * - ``test-top-pool_limit_64b``
     - 126 s
     - Pool at its limit in 68,648 cycles, 14,999 picks, 1,968 dry. 54,159
       entries, record at cycle 237,866.
   * - ``test-top-pool_limit_32b``, ``_16b``
     - 63 s, 44 s
     - Pool at its limit in no cycle, as the bound above allows. The checker
       counts from the first reset on, because the units' reset is a
       register whose value is random at the first edges of a simulation.
   * - ``test-top-rd_ids_all_16b``, ``_64b``
     - 5 s, 12 s
     - 128 IDs in flight, 852 and 1,412 next-cycle reuses
   * - ``test-top-rd_interleave_16b``, ``_64b``
     - 5 s each
     - 128 IDs, 36 and 728 next-cycle reuses, 24 and 5,183 interleaved beats,
       1,570 and 1,760 bursts out of order
   * - ``test-top-rd_fast_reuse_16b``, ``_64b``
     - 5 s, 4 s
     - At most 12 and 102 IDs in flight, no next-cycle reuse, 57 and 3,241
       interleaved beats, 39 and 965 bursts out of order
   * - ``test-top-rd_retry_mid_16b``, ``_64b``
     - 11 s, 5 s
     - 180 and 194 next-cycle reuses, 25 and 4,968 interleaved beats, 1,537
       and 1,638 bursts out of order
   * - ``test-model-stress``
     - 5 s
     - Committed files equal a fresh run, every case agrees with NumPy

The eight read-port cases also pass with ``TB_SEED=2`` and ``TB_SEED=3``.
``rd_interleave_16b`` reused an ID in the next cycle 10 times on seed 2, the
fewest of the three seeds.
