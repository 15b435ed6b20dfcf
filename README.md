# Ironbridge-Sort

Ironbridge-Sort is a stable merge-sort engine that merges up to 4,096 sorted
runs of 16-, 32- or 64-byte entries in one pass, between two 512-bit AXI4
ports. Keys of up to four columns are normalized into 132-bit unsigned keys on
arrival, merged by a twelve-level tree of shared cells, and the payload is
fetched from a SECDED-protected pool of staging lines as each key leaves the
root.

```
              AXI4-Lite
                  |
            +-----------+      +-------------+
            |  ibs_csr  |<---->| job engine  |---- records ----+
            +-----------+      +-------------+                 |
                                 | ctrl reads, run table       |
                                 v                             v
 AXI4 read  +-------------+ beats  +-----------+ keys +------+ entries +---------+ lines +-----------+ +------------+  AXI4 write
 ---------->| read sched  |------->|  staging  |----->| tree |-------->| out asm |------>| integrity |>| write mgr  |----------->
            | ARID pool   |<-------| line pool |      | 12   |         +---------+       +-----------+ +------------+
            +-------------+ refill,| key slots |<-----+ cells|  payload,  |
                            lines  +-----------+  pops+------+<--lines----+
```

## Features

- Merge of up to 4,096 sorted runs, stable on (key, run index). The tree sustains one entry per
  cycle on its own, and the whole block reaches 0.994 to 0.998 in steady state at 4,096 runs of
  random keys (see the results).
- Payload staging as one pool of 32,768 lines of 64 bytes with a free-line list and an
  admission count that keeps a line free for every run that holds none, so the tree never
  stops for want of payload space (`doc/staging.rst`). Every key carries its payload tag
  through the tree.
- Chunk requests served in forecast order: a tournament tree over the runs picks the run whose
  last landed key the merge will pass first, and the read scheduler pulls picks into a
  pick-ahead of four bursts whose lines are already allocated.
- Entries of 16, 32 or 64 bytes with up to four key columns: unsigned and two's-complement
  integers, IEEE 754 binary32 and binary64 (with -0.0 equal to +0.0 and NaN last), and byte
  strings, each ascending or descending with an optional null bit.
- Submission, completion and error-log rings in memory, a doorbell and a level interrupt.
- SECDED on the payload pool and its free-line list, the key slots, the read scheduler's
  fetch state, the output assembler's count table, the integrity checker's last-key table
  and output FIFO, the write manager's data FIFO, the commit queue, both checkpoint count
  tables and the run former's group assembly buffer. Parity on the tree FIFOs and on every
  per-run and per-channel table of the tree, which sit in register files from 512 entries
  up.
- Input order, output order, entry counts and an order-independent CRC-64 checksum checked
  end to end. Every error record names the unit, the run and the entry offset within the run.
- Up to 128 read bursts in flight with per-burst ARIDs, `SLVERR` retry and response timeouts.
  Writes use four AWIDs, and an ID whose B response timed out is retired until every burst
  on it has been answered, so a late B is never taken for another burst.
- Checkpoints: after an abort, a preempt or a fatal fault the block drains, writes the
  committed and arrived counts of every run with the totals and the last committed pair, and
  a resume job checks the checkpoint and continues the merge from it with output identical to
  an uninterrupted run (`doc/checkpoint.rst`).
- Run formation: unsorted input is sorted in groups of 16 by a pipelined sorting network
  and merged by the tree in local mode into runs of 8,192 entries, followed by the run table
  for the next merge pass (`doc/run_former.rst`). A tile end takes no compare slot in the
  tree. A stopped run-formation job checkpoints its last fully committed tile, and a resume
  forms the tiles after it again.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog sources and `.f` file lists (`rtl/ibs.f` is the whole block) |
| `dv/` | reference model, testbenches, bound checkers, formal harnesses, mutants, test cases |
| `doc/` | interface specification, unit pages, design review, verification |
| `syn/` | synthesis and elaboration scripts |
| `sw/` | C register header |

## Building and testing

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys,
eqy and Python 3 with NumPy. The test command is

```
make lint test elab
```

and `.ci/run` runs it together with `make formal`, `make coverage-report`
and `make mutants` (`doc/verification.rst`). `make elab` checks the
layout build (`LEVELS` 8) and the product build (`LEVELS` 12, also `make
elab-full` alone) for latches, loops and undriven or multiply driven nets,
first with the hierarchy kept, as synthesis keeps it, and then flattened.
The tests run on a build with coverage counters, and `make coverage` adds
the merged report, which must reach 90% of the RTL's lines and branches and hit
every cover point. `make mutants` applies each mutant row whose test passes to
a copy and runs that test, and a surviving row listed in `dv/mutants/proofs.tsv`
must pass its eqy equivalence proof instead. `make formal` runs the SymbiYosys
proofs side by side (bounded, each stating its depth, except the
forecast tree's k-induction). `make synth` and `make pnr` run
the ASAP7 flow (`doc/implementation.rst`).

`.ci/run` needs `ccache` besides the tools above and installs it from Debian
when it is missing. It starts lint, elaboration, the proofs and the mutant
rows beside the tests, and the rows take the compiled objects of the tests
from the cache. At its end it prints the wall and CPU time of every step and
of the whole run. The latest whole run, in a fresh clone of commit `3f686c9`
with `CI=true` and no `HOME` on 8 cores, passed in 2,034 seconds (34 minutes)
with 15,159 CPU seconds (252 core-minutes), and its build folder took 26 GB of
disk, about 17 GB of it the bench copies of the mutant rows
(`doc/verification.rst`). That is more than the 240 core-minutes a two-core
machine gives in the 120 minutes of CI, so the run is not shown to fit on two
cores, and no two-core run has finished.

## Results

Every figure below comes from `make test` (the target that prints it is
named) on the product build with `LEVELS` 12, a memory model of 500-cycle read
latency and full bandwidth. The steady-state window of a merge is the middle
80% of its output beats, as `doc/interface.rst` defines it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Merge rate in the steady-state window, 4,096 runs of random 8-byte keys, 64-byte entries, 253,952 entries (a window of 203,161) | 0.99 entries/cycle over a steady-state window of at least 200,000 entries (a job of at least 250,000) | 0.9942 | `make test` (`test-top-perf-64b`) |
| Same run, whole output | no target | 0.962 | `make test` (`test-top-perf-64b`) |
| Refills asked for with their leaf already dry, same run | no target | 13.6% | `make test` (`test-top-perf-64b`) |
| Job start (the `SQ_TAIL` write) to first output AW handshake, same run | 24,000 cycles | 21,993 | `make test` (`test-top-perf-64b`) |
| AR handshake to the next AR of the same ID, mean, same run | 517 cycles budgeted | 512.1 cycles | `make test` (`test-top-perf-64b`) |
| Merge rate in the steady-state window, 32-byte entries | 0.99 entries/cycle | 0.9980 | `make test` (`test-top-perf-32b`) |
| Merge rate in the steady-state window, 16-byte entries | 0.99 entries/cycle | 0.9980 | `make test` (`test-top-perf-16b`) |
| Job start to first output write, 16- and 32-byte runs | 24,000 cycles | 21,542 and 21,516 | `make test` (`test-top-perf-16b`, `test-top-perf-32b`) |
| Tail rate of the last eight runs of 48 entries (384 entries), each starting its turn with two chunks already staged, every key equal across 4,096 runs, 16-byte entries | no target, the case fails below 0.012 | 0.0165 | `make test` (`test-top-pool_equal_16b`) |
| Tail rate of the last six runs of 96 entries (576 entries), each starting its turn with two chunks already staged, every key equal or presorted disjoint runs across 4,096 runs, 64-byte entries | limit derived from the stated pipeline, 8 entries per 543-cycle round trip (0.014733) | 0.0147 (missed) | `make test` (`test-top-fcst_equal_64b`, `test-top-fcst_presorted_64b`) |
| Tail rate of one run drained alone, every key equal, 4,095 runs of 4 entries and then one of 584 (64-byte) or 392 (16-byte), over its last 576 or 384 entries | no target (the cases fail below 0.012). `doc/staging.rst` derives 8 entries per 589 cycles (0.0136) | 0.0137 (64-byte) and 0.0142 (16-byte) | `make test` (`test-top-fcst_lone_64b`, `test-top-fcst_lone_16b`) |
| Merge rate, 200 and 64 runs of random keys, 64-byte entries, steady-state window | no target | 0.759 and 0.273 | `make test` (`test-top-fcst_random_200`, `test-top-fcst_random_64`) |
| Merge rate, 64 presorted disjoint runs of 24 64-byte entries | no target | 0.020 | `make test` (`test-top-merge_disjoint`) |
| Merge rate, 4,096 runs of six 16-byte entries over three distinct keys | no target | 0.250 | `make test` (`test-top-merge_few_keys`) |
| Forecast tree picks per cycle, requests over 8 and 16 groups, `LEVELS` 12 and 8 | one every four cycles (0.25) from 8 groups | 0.323 and 0.520 at `LEVELS` 12, 0.474 and 0.527 at `LEVELS` 8 | `make test` (`test-forecast-rate`) |
| Same, requests over 4 groups | no target | 0.163 at `LEVELS` 12, 0.248 at `LEVELS` 8 | `make test` (`test-forecast-rate`) |
| Cycles at the payload pool's admission limit, 4,096 runs of 64-byte entries with split keys and W ready 25% of the time | reached (cover point) | 68,648 | `make test` (`test-top-pool_limit_64b`) |
| Merge tree alone, 4,096 always-ready leaves | 0.99 entries/cycle | 1.000 | `make test` (`test-tree-rate`) |
| Stall predictor hold rate | under 0.005 | 0 | `make test` (`test-tree-rate`) |
| Merge tree alone in local mode, 8 tiles, always-ready leaves, tiles 1 to 6 | 0.99 entries/cycle | 0.9899 (missed) | `make test` (`test-tree-local-rate`) |
| Merge tree, every key under one channel of deep cell k, cells 1 to 7 | cycle model's depth-8 figure less 0.01 (0.3652 to 0.9900) | 1.0000 to 0.9951 for cells 1 to 5, 0.7155 and 0.3702 for cells 6 and 7, all met | `make test` (`test-tree-deep-rate`) |
| Read beats accepted per cycle under random R interleaving | 0.99 | 0.9902 to 0.9921 | `make test` (`test-read`) |
| Run formation over 32 tiles, 64-byte entries, 262,144 entries, whole output | 0.85 entries/cycle | 0.9350 | `make test` (`test-top-rf-perf-64b`) |
| Same with 16-byte entries | 0.85 entries/cycle | 0.9484 | `make test` (`test-top-rf-perf-16b`) |
| Last AXI response to idle with checkpoint, 4,096 runs, third `SLVERR` on run 4095 | 4,096 cycles | 1,464 (`CKPT_CYCLES` 1,466) | `make test` (`test-top-ckpt_slverr_4095`) |
| Same, preempt with 128 output bursts of 16-byte entries awaiting B | 4,096 cycles | 823 (`CKPT_CYCLES` 825) | `make test` (`test-top-ckpt_budget_preempt`) |
| Same, resumed job whose final output B never comes, from its time-out | 4,096 cycles | 705 (`CKPT_CYCLES` 704) | `make test` (`test-top-ckpt_wr_timeout`) |
| Same, run formation of 2, 16 or 62 entries of 32 bytes, `DECERR` on an early chunk, or `PREEMPT` or `ABORT` 100 to 600 cycles after its first input AR, 50-cycle B, to `STATUS.BUSY` clear | 4,096 cycles | 2,150 to 2,236 | `make test` (`test-top-rf_budget_*`) |
| Same, `DECERR` on the run-table read of a job fetched behind a completed job while the units still clear their tables, and on its first chunk read | 4,096 cycles | 2,062 and 3,577 to `STATUS.BUSY` clear (`CKPT_CYCLES` 2,058 and 3,573) | `make test` (`test-top-budget_table_decerr`, `test-top-budget_chunk_decerr`) |
| RTL lines and branches hit by the tests, merged | 90% each | 98.39% and 97.80% | `make coverage` |
| Cover points hit | all 170 | 169, with `UNSUPPORTED` (which this build cannot produce) excluded with its reason | `make coverage` |
| Mutant rows killed or proved equivalent | every row, at most two waived | 59 killed and 5 proved of 66, M03 and M28 waived | `make mutants` |
| Clock, ASAP7 slow corner, whole block before placement | 450 MHz (2,222 ps) | worst register path 11.6 ps, no failing endpoint (load-bound, tree level 12 to level 11), fifth attempt, met, on the RTL of commit `e7ff5c4` | `make synth` |
| Same, tree levels 11 and 12 alone, inputs from registers | 450 MHz (2,222 ps) | 41.3 and 65.1 ps | `make synth SYN_TOP=ibs_tree_level_syn` (`doc/implementation.rst`) |
| Same, 256-way build (the layout configuration) | 450 MHz (2,222 ps) | worst register path -640.4 ps, on older RTL, not rerun | `make synth SYN_LEVELS=8` |
| Layout of `tree_cell_8` (256-way build, leaf cell) at 450 MHz, WC and BC | no negative slack, every net routed, no DRC violation | setup 34.6 and 275.3 ps, hold 69.1 and 4.2 ps, all 16,937 nets routed, no DRC violation, met with the earlier port constraints | `make pnr PNR_UNITS=tree_cell_8`, `make pnr-report` |
| Layout of `tree_cell_5` | same | setup 272.3 and 558.5 ps, hold 68.3 and 5.4 ps, all 13,261 nets routed, no DRC violation, met | `make pnr PNR_UNITS=tree_cell_5` |
| Layout of `ckpt_lane` | same | setup 863.2 and 1,204.2 ps, hold 78.1 and 12.9 ps, all 4,180 nets routed, no DRC violation, met | `make pnr PNR_UNITS=ckpt_lane` |
| Layout of `tree_ctrl` | same | setup 558.7 and 714.3 ps, hold 62.2 and 7.5 ps, all 304 nets routed, no DRC violation, met | `make pnr PNR_UNITS=tree_ctrl` |
| Layout of `rf_fetch` | same | setup 114.2 and 503.8 ps, hold 70.3 and 8.3 ps, all 2,795 nets routed, no DRC violation, met | `make pnr PNR_UNITS=rf_fetch` |
| Layouts of `csr` and `read_ar` | same | setup 866.9 and 1,207.8 ps, hold 67.8 and 7.7 ps, all 10,003 nets routed (`csr`), setup 461.1 and 662.6 ps, hold 77.0 and 9.0 ps, all 3,641 nets routed (`read_ar`), no DRC violation, met | `make pnr PNR_UNITS="csr read_ar"` |
| Layout of `read_ctrl` | same | setup 117.9 and 506.3 ps, hold 69.8 and 1.8 ps, all 13,412 nets routed, no DRC violation, met | `make pnr PNR_UNITS=read_ctrl` |
| Layout of `job_engine` | same | setup 95.9 and 534.9 ps, hold 32.3 and 2.9 ps, all 58,334 nets routed, no DRC violation, met, on the RTL of commit `e7ff5c4` | `make pnr PNR_UNITS=job_engine`, `make pnr-report` |
| Layout of `rf_place` | same | setup 873.0 and 1,213.7 ps, hold 47.6 and 9.8 ps, all 12,696 nets routed, no DRC violation, met, on the RTL of commit `e7ff5c4` | `make pnr PNR_UNITS=rf_place`, `make pnr-report` |
| Layout of `read_route` | same | setup 25.7 and 434.1 ps, hold 71.7 and 10.0 ps after global routing, detailed routing not finished in two attempts (killed at 15.0 GB) | `make pnr PNR_UNITS=read_route` |
| Layout of `out_write_mgr` | same | setup 221.9 and 566.9 ps, hold 57.5 and 10.6 ps after global routing, detailed routing not finished in two attempts (9,961 violations after the first iteration, 17.3 GB) | `make pnr PNR_UNITS=out_write_mgr` |
| Port budgets of `syn/ibs.sdc` on a stand-in netlist with a propagated clock, WC and BC | minimum input delay 111.1 ps, minimum output delay 44.4 ps, input to output 838.8 ps, each within 5 ps | 108.5 and 110.1 ps, 47.0 and 45.5 ps, 838.8 ps at both corners, met | `make sta-ports` |
| Layout of `ckpt_queue` | same | stopped in global routing on congestion (GRT-0116) | `make pnr PNR_UNITS=ckpt_queue` |
| Layouts of `rf_gab`, `tree_cell_1` and `tree_cell_3`, on older RTL | same | met (`doc/implementation.rst`) | `make pnr PNR_UNITS=rf_gab` and so on |
| Layouts of the other units | same | see the known issues | `make pnr` |
| Unit netlists of `syn/units.mk` leave reset from X with every control output known, in Icarus | every unit | the 26 units changed or added since the older run pass on the current RTL, 4 unchanged units fail on the older run (`dv/known_issues.txt`) | `make gate-reset-units` |
| Top-level merge test with one unit's netlist in place of its RTL | passes | 21 changed or added units pass on the current RTL in 6,241 cycles, as on the RTL, and the other units passed on older RTL | `make gate-merge-units` |
| Error and recovery: each of `PAY_ECC`, `KEY_ECC`, `FREE_ECC`, `FCST_PARITY`, `TREE_PARITY` and `TREE_TABLE` planted mid-merge at 64 and 16 bytes, then a clean job without reset | record, committed output and the next job exactly as the model gives | 12 of 12 cases pass | `make test` (`test-top-err_*`) |

`make test` runs 289 targets. Those listed in `dv/known_issues.txt` fail
with the reasons given there and do not fail the run.

## Known issues

- Full-size timing before placement is met at the fifth attempt with 11.6
  ps to spare (`make synth`, on the RTL of commit `e7ff5c4`). The worst
  path runs from `q_chan` of the level-12 cell through a buffer of the
  level-11 store, which also drives the store's macro read address, to the
  wake match of the level-11 cell, so its margin depends on how placement
  buffers that net. The block has not been placed whole.
- The layouts are not finished. `make pnr` has 63 units of the 256-way
  build, each under 50,000 cells, and every module that holds logic of its
  own is a unit or part of one, apart from the glue of split parents, which
  only `make synth` times (`doc/implementation.rst`). On the current RTL
  and constraints `tree_cell_5`, `tree_ctrl`, `ckpt_lane`, `rf_fetch`,
  `rf_place`, `csr`, `read_ar`, `read_ctrl` and `job_engine` meet every
  release criterion. `job_engine` needs the machine to itself, because its
  detailed routing peaks at 22.4 GB. `read_route` was not finished
  in two attempts, because its detailed routing needs more than 15 GB, and
  neither was `out_write_mgr`, whose detailed routing reached 17.3 GB and
  was stopped in both attempts to give a CI run the machine. `tree_cell_8` passed global routing
  without negative slack, and neither of its two attempts on the current
  constraints finished (the shell that ran the first ended, and the disk
  filled during the second). It met every criterion with the earlier port
  constraints. `ckpt_queue` stopped in
  global routing on congestion, and `out_fifo` and `out_integrity_in` were
  killed by the kernel for memory in detailed routing while other jobs
  shared the machine. Each of these had one attempt on its current RTL.
  `rf_gab`, `tree_cell_1` and `tree_cell_3` met every criterion on older
  RTL, `tree_cell_2` missed BC hold by 0.7 ps before the hold margin, and
  the other units have not been laid out on the current RTL.
- The gate-level checks run unit by unit. The units changed or added since
  the older run pass on the current RTL. Four unchanged units (`ckpt_lane`,
  `rf_gab`, `read_tag_state`, `read_tag_fields`) leave reset with a control
  output unknown in the older run, and the merge test does not run on the
  units whose top is a wrapper or whose RTL has unpacked array ports. The
  whole 256-way netlist has not been simulated (`doc/implementation.rst`).
- In the read scheduler the RID lookup of the outstanding mask stays 128:1 so
  that an ARID returns in the cycle of its `RLAST` (`doc/read_sched.rst`).
- The merge tree alone in local mode drains tiles 1 to 6 at 0.9899 against
  0.99 (`test-tree-local-rate`). Each tile drains at 0.9993, and about 79
  cycles are lost at each switch of halves while the deep cells finish the
  fill of the other half (`doc/tree.rst`). Run formation at the top level
  meets 0.85.
- A run drained alone (every key equal, or presorted disjoint runs) gets 8
  entries per round trip from the free of a key half to the next chunk's keys
  in the leaf. The stated pipeline gives 543 cycles, but the read scheduler
  sends the chunk event 10 cycles after the last beat where staging's page
  allows it in that beat's cycle, so the round trip takes 562 cycles and
  `test-top-fcst_equal_64b` and `test-top-fcst_presorted_64b` measure 0.0147
  against the derived 0.014733 (`make trace-top-fcst_equal_64b` shows each
  stage).
- The stall predictor's rule, no request deferred in a shallow cell once the
  tree is settled, is proved in one job shape only (`formal-tree-shallow_full`,
  four runs of four keys, 62 steps). In the free environment the first
  request in a settled tree comes after step 52, and `formal-tree-shallow`
  stops at 48 steps, so it does not reach its property (`doc/tree.rst`).
- The forecast proof (`formal-forecast-once`) is an unbounded k-induction at
  `LEVELS` 2 and assumes that the move queue never overflows, which the bound
  checker asserts in simulation at every size. The pool proof
  (`formal-pool`) is bounded at 12 cycles with 8 lines and leaves out the
  forecast tree (`doc/staging.rst`).
- A resume whose read fault falls on the chunk that holds a run's seed entry
  (`committed[r] - 1`) reports an offset past the chunk's first entry (for
  example 19 for the chunk of entries 16 to 19 with 19 committed), where the
  interface specification names the chunk's first entry
  (`test-top-resume_part_chunk_l12`, `test-top-l8-resume_part_chunk_l8`).
  The specification does not say whether a resumed run's first chunk counts
  from its first slot, so either the design or that sentence is to change.
  Seed 95 of `make soak-top SOAK_LEVELS=8` gives offset 2 where the model
  gives 0 on a resumed run's first chunk, which has not been traced to the
  same cause.
- After an uncorrectable count word the run's later entries carry offsets
  counted on from the bad word, but their lines are never issued. A burst
  whose write-manager data word is uncorrectable has already issued its AW,
  so it is sent with its strobes cleared rather than held back
  (`doc/output.rst`).
