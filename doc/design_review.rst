Design review
=============

The architecture was reviewed before design work by reviewers who had no part
in it. They worked concrete cases through the plan and kept only faults they
could show. A second reading of the plan added cases S1 to S5, and the
top-level rate measurement added P1, whose figures come from the idle-cycle
breakdown of the performance tests. The payload pool that P1 led to was
reviewed in the same way, which added Q1 to Q5. The forecast request order
that followed P1's second miss was reviewed again, which added F1 to F3, and
the rate model added F4 before that order was built. Two statements of the
forecast order were then corrected from what was built and measured, without
a second review (G1 and G2). The error and recovery cases added K1. Every fault below was
fixed in the plan or the specification, and the last column names the test or
run that covers it, or says that none exists yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Every root request names channel 0. A two-stage compare that reads only head and second entries cannot serve a third request in a row, so the root manages two requests in three cycles.
     - critical
     - Cells 1 to 7 read three entries per input and precompare the five pairs one and two pops ahead. The refill round trip of those cells is at most six cycles.
     - ``test-tree-rate``, ``test-tree-deep`` (cells 5 to 7 are a known issue), ``formal-tree``, ``test-top-perf-64b``
   * - R2
     - In local mode the root switches to the other tree half after the last tile, which is empty and never finished, so the job never ends.
     - critical
     - Unused leaves of the last tile and every leaf behind its last flagged entry are flagged finished.
     - ``test-tree-local`` for the tree side (1, 2, 3 and 7 tiles under random leaf and root stalls), ``test-run-former`` for the leaf announcements, and for whole jobs ``test-top-runform-1tile``, ``test-top-runform-short-last``, ``test-top-runform-32tiles``, ``test-top-rf_tile_edges`` (exactly one tile, and short last tiles) and ``test-top-rf-perf-64b`` (32 tiles, which end with correct output and miss only the rate, a known issue). These jobs end with an odd and with an even tile count, and each must finish within its cycle watchdog.
   * - R3
     - A resumed job either fails every time (seeded output totals against unseeded input totals) or never checks its committed prefix.
     - critical
     - The checkpoint holds input totals, committed and arrived counts per run, committed output totals and the last committed pair, and resume seeds every check from them.
     - ``test-top-ckpt_points_a`` to ``_d`` (20 stops drawn on fixed seeds over a 4,096-run job, each resumed), ``test-top-ckpt_edges``, ``test-top-ckpt_model_start``, ``test-top-resume_fill``, ``_mid``, ``_final`` and ``test-top-ckpt_corrupt_chunk`` (a fault planted before the checkpoint fails the resumed job). ``test-top-ckpt_codes_out`` and ``test-top-ckpt_unit_faults`` end resumed jobs with ``OUT_ORDER``, ``COUNT``, ``KEY_ECC``, ``ORDER_ECC``, ``CKPT_ECC``, ``STATE_ECC`` and ``TREE_TABLE`` and then resume them to good output, and ``test-top-ckpt_tree_parity`` does the same with ``TREE_PARITY``. ``test-integrity``, ``test-staging`` and ``test-read`` cover the seeded checks in the units.
   * - R4
     - A read or B response that never answers ends the job, but the drain waits for it forever, and a reset returns its ID while the response can still arrive.
     - critical
     - Timed-out IDs are stale. The drain stops waiting, late beats are dropped and counted, and the ID returns on its own ``RLAST``. B responses get the same age check. ``rst_n`` is ARESETn of all three interfaces.
     - ``test-top-rd_noresp``, ``test-top-wr_nob``, ``test-read``, ``test-write-mgr``. The checkpoint part: ``test-top-ckpt_codes_resumed`` (a read that never answers in a resumed job ends it with record and checkpoint, then the next resume is good), ``test-top-ckpt_slverr_4095`` (budget measured) and ``test-top-ckpt_wr_timeout`` (an output B that never answers in a resumed job, budget measured from the time-out, a second resume that times out on the stale burst, then a reset and a good resume). ``test-job`` checks that ``CKPT_CYCLES`` counts from a read or write time-out.
   * - R5
     - Beats 0 to 2 of the last burst of run 4095 are ``OKAY`` and beat 3 is ``SLVERR``. The retry succeeds but the input totals already hold the first attempt, so the good job fails its end check.
     - major
     - Each burst keeps a partial count and sum, restarted per attempt and added only at an all-``OKAY`` ``RLAST``, in run order.
     - ``test-top-slverr_last_4095_x1``, ``_x2``, ``_x3``, ``test-read``
   * - R6
     - A leaf channel owes two entries and its inputs land four cycles apart, so only one retry is queued and the FIFO stays one short for thousands of cycles. A push racing a late deferral leaves the channel hung.
     - major
     - Retry eligibility is a level, a served retry re-queues the channel, and recording a deferral re-checks the inputs.
     - ``test-tree-basic`` (random leaf starvation, runs of length 0 to 4), the tree checker's retry assertion, ``formal-tree``
   * - R7
     - Second chunks fetched strictly after all first chunks arrive too late for the runs near 4,095, and the root stalls, cutting the rate to about 0.95.
     - major
     - Urgent and normal request queues. First chunks and chunks for runs with no staged key left are urgent.
     - ``test-top-perf-64b``. With the payload pool neither the first write (24,600 cycles against 24,000) nor the rate meets its target, see the known issues.
   * - R8
     - Tile ends that cost a compare slot per leaf pair cut run formation to about 0.867 entries per cycle.
     - major
     - The tile end is a flag on the last entry with per-input exhausted marks. A request that reaches a leaf pair past its tile end is added to the channel's owed count at admission and takes no compare slot, which in cells 10 to 12 needs a further read of the channel tables a cycle ahead of admission and an owed count split by writer.
     - ``test-tree-local``, ``test-tree-local-rate`` (0.9899 over tiles 1 to 6 against 0.99, a known issue, each tile drained at 0.9993), ``test-top-runform-32tiles`` (0.9480) and ``test-top-rf-perf-64b`` (0.9352) against 0.85, ``test-top-rf-perf-16b`` and the reported rate of ``test-top-rf_tile_ends``
   * - R9
     - A resume preempted while its checkpoint is half loaded writes a checkpoint from the half-loaded table and destroys the good one.
     - major
     - No checkpoint is written before the loaded one has passed its check. Every resume that ends without a checkpoint of its own and without writing to the area it loaded sets record flag [1] and ``CKPT_INFO.STANDS``. This includes a resume stopped after its check and before its start, and a started one whose checkpoint write fails in an area apart from the loaded one. A checkpoint area equal to or overlapping the loaded one is treated as the loaded one.
     - ``test-top-resume_start_abort_4``, ``_preempt_4``, ``_abort_3`` and ``_preempt_3`` (a stop at every cycle over the end of the check walk and the start), the ``test-top-l8-resume_end_*`` cases (commands and faults in that window), ``test-top-ckpt_edges`` (preempt and ``DECERR`` while the checkpoint loads, then resume from the original), ``test-top-ckpt_bad`` and ``test-top-resume_ckpt_bad`` (``CKPT_BAD`` for bad header fields, sums and counts), and ``test-top-ckpt_info`` (``CKPT_INFO.LOADING`` read throughout a load, ``WRITTEN`` kept until the next fetch and clear once the next job runs). ``test-job`` covers the resume of an empty checkpoint area (``CKPT_BAD``, flag [1]). ``test-top-resume_own_abort``, ``_preempt``, ``_fault``, ``_same``, ``_totals_l12`` and ``_edge_l12``, their ``test-top-l8-`` forms with ``_totals_l8`` and ``_edge_l8``, and ``test-top-l8-resume_own_rf_stop``, ``_rf_table`` with ``test-top-resume_own_rf_stop_l12`` and ``_rf_table_l12`` refuse a burst of a started resume's own checkpoint in an area apart from, equal to or across the loaded one. ``test-job`` covers the same ends in the unit bench, and the soak draws them (``make soak-top``).
   * - R10
     - A descending binary64 column sorts NaN first.
     - major
     - After the descending inversion a NaN's value bits are set to all ones.
     - ``test-keynorm``, ``test-top-types_16b``, ``_32b``, ``_64b``
   * - R11
     - A 16-byte job uses one payload word per half, so a bank chosen from the beat position alone puts every access on one single-port bank.
     - minor
     - The payload bank select includes run-index bits.
     - ``test-staging`` (``staging_16b_rate``), ``test-top-perf-16b``
   * - R12
     - The checkpoint budget left out draining a full commit queue of 16-byte entries after the last B response.
     - minor
     - The commit queue drains at two entries per cycle or more.
     - ``test-write-mgr`` (``wr_drain_128``), ``test-ckpt`` (drain rate) and ``test-top-ckpt_budget_preempt`` (preempt with 128 output bursts of 16-byte entries awaiting B, whose held responses then return together, 823 cycles against 4,096). ``test-top-ckpt_wr_timeout`` measures the budget after an output B that never comes.
   * - S1
     - A bit flip in the unprotected per-run fetch state moves the read of run 6 into run 7. Counts and checksums are taken from what arrived, so the job is marked good with entries lost and duplicated.
     - critical
     - Every fetch-state word carries SECDED and the ID table is protected. An uncorrectable error ends the job with ``STATE_ECC``.
     - ``test-read`` (single and double flips in the fetch state and the ID table)
   * - S2
     - A preempted run-formation job cannot resume from per-run committed counts, because a leaf holds a tile, not a run in memory.
     - critical
     - A run-formation checkpoint records the last fully committed tile boundary with the totals at that boundary, and a resume forms the next tile again.
     - ``test-top-rf_preempt_mid``, ``test-top-rf_preempt_boundary``, ``test-top-rf_slverr_x3`` and ``test-top-rf_stage_ecc2`` (stop, tile-boundary checkpoint, resume, output equal to the uninterrupted job), ``test-top-rf_fill_stops``, ``test-top-rf_preempt_resumed`` and ``test-top-rf_ckpt_bad`` (stops in tile 0, during a resume's load and in a resumed job, and corrupt tile-boundary checkpoints), ``test-top-rf_gab_ecc2_resumed`` (``RF_ECC`` in a resumed job, record naming the absolute tile, then a good resume), ``test-ckpt`` (tile counts, boundary totals and key in the image) and ``test-job`` (tile counts judged at resume).
   * - S3
     - After a write timeout the late B of the stale burst is credited to a later burst, so a checkpoint or record can be reported before its own B, or every later B is held behind a lost one.
     - critical
     - Outstanding writes are tracked in issue order per AWID with timed-out entries marked stale. Since Q2 the ID of a timed-out burst is retired and records go out on an ID that is not retired.
     - ``test-write-mgr`` (late B after a timeout), ``test-top-wr_nob``, and the cases of Q2
   * - S4
     - After a failed end-of-job checksum the zero-commit checkpoint keeps the arrived counts and input totals, so every resume fails the same way.
     - major
     - A failed end-of-job check also clears every arrived count, the input totals and the last committed pair.
     - ``test-top-ckpt_corrupt_chunk`` and ``test-top-ckpt_bad`` (``COUNT`` and ``CHECKSUM`` failures, each checked for the cleared checkpoint and followed by a good resume), ``test-top-ckpt_unit_faults`` (an uncorrectable commit-queue word, cleared checkpoint checked, then a good resume), ``test-ckpt`` (cleared checkpoint image), ``test-job`` (a count or checksum mismatch asks for a cleared checkpoint).
   * - S5
     - The arrived counts have no table that can be written at one beat per cycle, so the checkpoint takes over 5,000 cycles.
     - major
     - A second 256 x 512-bit table holds the arrived counts with a write enable per 32-bit lane, updated when a chunk is added to the input totals.
     - ``test-top-ckpt_slverr_4095`` (1,464 cycles), ``test-top-ckpt_budget_preempt`` (823 cycles) and ``test-top-ckpt_wr_timeout`` (705 cycles from the time-out) measure the budget at the ports and read ``CKPT_CYCLES``. Every checkpoint plan checks the arrived counts against the input totals. ``test-ckpt`` writes both tables at one beat per cycle, and ``test-read`` checks the arrived-count pulses that feed them.
   * - P1
     - 4,096 runs of random keys at 64 or 16 bytes. The root is idle in about 3.8% of the steady-state window. In 3.2% (3.3% at 16 bytes) a leaf is empty while its refill is on the bus or not yet visible, and in 0.6% (0.3%) its refill waits for a free ARID. No idle cycle has a leaf whose refill has not been requested. 18% of the refills are requested only when the leaf is already empty, because a half is released only after its last entry has been output, and such a refill takes about 530 cycles to land. The 128 ARIDs are all taken in about half of the window, but each returns to the AR channel one cycle after its ``RLAST``, and the loop of 535 cycles holds 21 cycles in which the ARID waits for a request. The merge rate stays near 0.96.
     - major
     - The read scheduler returns an ARID one cycle after ``RLAST`` and gives urgent bursts their own AR queue, which halved the ARID share but left the rate unchanged. The payload was then pooled (32,768 lines with a free-line list and the admission count), keys carry a payload tag, and a run asks for its next chunk as soon as a key half has been popped (rows Q1 to Q5).
     - ``test-top-perf-64b``, ``test-top-perf-16b`` (breakdown printed by ``dv/checkers/ibs_perf_chk.sv``), ``test-read``. With the payload pool and line credits at each pop, ``test-top-perf-16b`` measures 1.0000 and passes, and ``test-top-perf-64b`` measures 0.9730 with a 515.9-cycle ARID loop and stays a known issue (refills now wait for an ARID, see the read scheduler page). Promotions of a dry leaf's queued chunk and a refill taken every cycle leave it at 0.9729. With the forecast order and dry runs kept in it (F4), ``test-top-perf-64b`` measures 0.9952 and passes, and the promotions are gone.
   * - Q1
     - A 64-byte run of length 5 takes four lines for its one-entry second chunk, and three are never read or returned, so the job fails its line count. A resume of 4,096 such runs with c_r = 4 fetches seed chunks whose lines no key releases, and the admission count stays at the pool.
     - critical
     - Only beats that carry an entry to be merged take a line. The seed entry and entries outside c_r to the run's length take none, and the last merged entry of each line carries the tag's last flag, which returns the line.
     - ``test-top-pool_len1_len5_16b``, ``_32b``, ``_64b``, ``test-top-pool_resume_16b``, ``_32b``, ``_64b`` and ``test-top-pool_resume_seed_16b``, ``_32b``, ``_64b``, which resume 4,096 runs of 5 entries at c_r = 4 (each ends good, which a missing line would turn into ``LINE_LOST``), the staging checker's line bitmap, ``test-staging`` (runs of 1 and 5 entries and resumed first chunks at 16, 32 and 64 bytes, each job ending with the line count check)
   * - Q2
     - A B response times out, the drain writes the checkpoint on the same single AWID, and the late B of the old burst is taken as the checkpoint's. From then on every burst is committed on its predecessor's B.
     - critical
     - Four AWIDs. An ID whose B timed out is retired until every burst on it is answered, its late responses are counted in ``WR_STRAY`` and dropped, and the drain writes on an ID that is not retired.
     - ``test-write-mgr`` (late B during the drain and during the next job, every ID retired), ``test-top-ckpt_wr_late_drain``, ``test-top-ckpt_wr_late_next``, ``test-top-ckpt_wr_timeout`` and ``test-top-wr_nob``, where the testbench follows the AWIDs at the port and checks that no AW uses a retired ID and that ``WR_TIMEOUT`` and ``WR_STRAY`` match its own count
   * - Q3
     - Every key equal across 4,096 runs. Runs popped during the fill asked earlier and hold the headroom, so the one run being drained gets a chunk only when dry, about 0.008 entries per cycle. Ranking 4,096 waiting requests by staged keys needs a search.
     - major
     - Requests raised within the last read latency go first, then those with fewer staged keys, in FIFO queues by class. The rate of a run drained alone is stated as a limit of the design.
     - ``test-top-pool_equal_16b``, ``_32b``, ``_64b`` and ``test-top-pool_presorted_16b``, ``_32b``, ``_64b`` (tail rate against 0.012), ``make rate-model``, ``test-staging`` (a freed run's own request admitted ahead of older ones, a run holding no chunk served as urgent)
   * - Q4
     - The 256-way build needs at least 2,032 lines for E and 1,024 for the first-chunk reservations, more than a 2,048-line pool, so the root can stop for want of lines.
     - major
     - Every build sizes its pool to at least E + 4 x runs (4,096 lines at 256 ways), and an elaboration check rejects a build that does not.
     - ``make elab`` (both builds), ``lint-staging`` at ``LEVELS`` 8 and 12, ``test-staging`` (4,096 lines with E = 2,128 at ``LEVELS`` 8, 32,768 with E = 9,824 at 12). The layout build's netlist test has not run, because no 256-way netlist exists yet.
   * - Q5
     - A double-bit payload error mid-job: the assembler knows the run and the line, not the chunk, so the record cannot name the entry offset. Output-order faults have the same gap.
     - major
     - A per-run count of entries read by the output assembler, seeded with c_r at resume, gives every output entry's offset.
     - ``test-top-pool_offsets_pay``, ``_16b``, ``_64b`` and ``test-top-pool_offsets_order``, ``_16b`` (fresh and resumed, run and offset from the case plan), ``test-top-ckpt_pay_ecc`` (fresh and resumed), ``test-out-asm``, ``test-staging``. ``test-top-ckpt_offset_ecc`` and ``test-top-ckpt_offset_corr`` flip two bits and one bit of a run's word in that count table mid-merge (``OFFSET_ECC`` with a checkpoint and a good resume, or a corrected count counted in ``OFFSET_CORR``).
   * - F1
     - Run r pops its last staged key with nothing in flight, so its request leaves the forecast tree and a clear of its slot starts up the tree. A pick a few cycles later still sees r at its group's root and takes it again, or a pick and the take-off fall in one cycle. A good job then ends with a staging error or fetches a chunk twice.
     - critical
     - One waiting bit per run, tested and cleared by the pick and by every take-off in the same pipeline stage, so only the first takes the request. A group is passed over from the cycle a clear of one of its slots is raised until that clear has passed the group-root minimum.
     - ``test-forecast`` (random raise, take-off and pick sequences against the bench's own model, and the take-off and the pick of one run in the same cycle and one cycle apart), ``test-forecast-parity`` (a cleared waiting bit ends the job with ``FCST_PICK``), ``formal-forecast-live`` (no error and a waiting request picked within 10 quiet cycles, bounded at 18 cycles) and ``formal-forecast-once`` (no request picked twice, k-induction without a bound at ``LEVELS`` 2), the bound checker ``dv/checkers/ibs_forecast_chk.sv``, and the random 4,096-run merges ``test-top-perf-64b``, ``-32b`` and ``-16b``
   * - F2
     - A request raised while the chunk before it is in flight joins only when that chunk lands, so a run has one chunk in flight. A run drained alone falls to 4 entries per round trip, and a 64-run random merge to about 0.51.
     - major
     - Such a request joins at once, keyed by the last key of the half that has just freed, which is never later than the true forecast. Two chunks per run can be in flight.
     - ``test-top-fcst_equal_64b`` and ``test-top-fcst_presorted_64b`` against 8 entries per round trip of 543 cycles, which ``doc/staging.rst`` derives stage by stage (both measure 0.0147 and stay known issues, because the keys reach the leaf 562 cycles after the free, see ``trace-top-fcst_equal_64b``), ``test-top-pool_equal_*`` and ``test-top-pool_presorted_*`` (against 0.012), ``test-top-fcst_random_64`` (reported)
   * - F3
     - With groups of 256 consecutive runs, a 200-run job sits in one group, and every pick passes that group over for 17 to 25 cycles, so most refills go out after their leaf is dry.
     - major
     - Groups by run mod 16 in every build.
     - ``test-forecast`` (pick rate with requests in 1, 4, 8 and 16 groups, reported), ``test-forecast-rate`` (row G2), ``test-top-fcst_random_200`` (reported)
   * - F4
     - 4,096 runs of random keys at 64-byte entries with the forecast order as first planned. A run that holds no chunk moves to the urgent queue, which is served ahead of the forecast tree. The read side runs at its capacity, so once it is behind every ARID serves dry runs in the order they ran dry, and the forecast order is not used. The rate model gives 0.9708, 0.9823 and 0.9828 at 64, 32 and 16 bytes, and the RTL built that way measured 0.9712, 0.9828 and 0.9838.
     - major
     - A dry run's request stays in the forecast tree in forecast order, is marked dry and is picked without the room check, since its run is already charged one chunk. A FIFO of dry runs is served when admission holds the forecast head back, so a run that holds no line is still always served. The urgent queue keeps only first chunks and seed reads.
     - ``make rate-model`` (0.9936, 0.9987 and 0.9988 in the model), ``test-top-perf-64b``, ``-32b`` and ``-16b`` (0.9952, 0.9982 and 0.9983 in the steady-state window), ``test-forecast`` and ``test-staging`` (dry marks and the FIFO fallback), ``make formal-pool``
   * - G1
     - The forecast order as first stated sends the request of a run that holds no line (a dry run) to the urgent queue. At 64-byte entries the read side is behind, so every ARID then serves dry runs in the order they ran dry. The RTL built that way measured 0.9712 at 64 bytes in ``test-top-perf-64b``, and ``test-top-perf-32b`` and ``-16b`` fell to 0.9828 and 0.9838 from 1.0000 and 0.9998 with the earlier request order (row F4).
     - major
     - The statement was corrected to what F4 built. Dry runs stay in forecast order and are picked without the room check, and a FIFO of dry runs in the order they ran dry is served when admission holds the minimum back.
     - ``test-forecast`` (dry marks against the bench's model, a dry minimum picked without room, and dry runs picked in mark order behind a minimum that is not dry), ``test-staging`` (a run holding none picked as a dry run with A at its limit), ``test-top-pool_limit_64b`` (the pool at its limit), ``test-top-perf-64b``, ``-32b`` and ``-16b`` (0.9952, 0.9982 and 0.9983 when the change was made, and 0.9943 at 64 bytes on the current RTL)
   * - G2
     - The pick rate was stated as one pick every two cycles with requests over four groups or more. A group picks at most once per replay round trip of 2 x (``LEVELS`` - 4) + 9 cycles, so four groups give 0.163 picks per cycle at ``LEVELS`` 12 and 0.248 at ``LEVELS`` 8.
     - major
     - The statement was corrected to the read side's need, one pick per four cycles (one burst per four R beats), with requests over eight groups or more. Any job of 16 runs or more spreads over all 16 groups.
     - ``test-forecast-rate`` (8 and 16 groups against 0.25 picks per cycle at ``LEVELS`` 12 and 8: 0.323 and 0.520, 0.474 and 0.527; 4 groups reported without a target)
   * - K1
     - An uncorrectable key slot is popped in the middle of a merge. Staging keeps the payload tag under the same code as the key, so the tag can name another entry's line or a free one. The tree reports ``KEY_ECC`` but passes the entry on unmarked, and only the stop that the report causes, six register stages later, keeps the output assembler from reading and returning that line.
     - major
     - The tree marks every output ``bad`` from the first ``KEY_ECC`` report of a job on, as from the first ``TREE_PARITY`` report, so the assembler issues no payload read and returns no line for the entry or any later one.
     - ``test-top-err_key_ecc_64b`` and ``_16b`` (fault mid-merge, then a clean job on the same block), ``test-out-asm`` (the entry in the cycle of the stop), the ``a_out_bad`` checker in ``test-tree-ecc`` and ``test-tree-table``
