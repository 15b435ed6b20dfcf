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
elab-full` alone) for latches, loops and undriven or multiply driven nets. The
product build took 45 seconds in `make elab-full`.
The tests run on a build with coverage counters, and `make coverage` adds
the merged report, which must reach 90% of the RTL's lines and branches and hit
every cover point. `make mutants` applies each mutant row whose test passes to
a copy and runs that test, and a surviving row listed in `dv/mutants/proofs.tsv`
must pass its eqy equivalence proof instead. `make formal` runs the SymbiYosys
proofs side by side (bounded, each stating its depth). `make synth` and `make pnr` run
the ASAP7 flow (`doc/implementation.rst`).

`.ci/run` needs `ccache` besides the tools above and installs it from Debian
when it is missing. It starts lint, elaboration, the proofs and the mutant rows
beside the tests, and the rows take the compiled objects of the tests from the
cache. The latest whole run, in a fresh clone with `CI=true` and no `HOME`,
took 5,864 seconds (98 minutes) on 8 cores, sharing the machine with two
unit layouts for its whole length (`doc/verification.rst`). It has not been
timed on a machine of its own.

## Results

Every figure below comes from `make test` (the target that prints it is
named) on the product build with `LEVELS` 12, a memory model of 500-cycle read
latency and full bandwidth. The steady-state window of a merge is the middle
80% of its output beats, as `doc/interface.rst` defines it.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Merge rate in the steady-state window, 4,096 runs of random 8-byte keys, 64-byte entries, 253,952 entries | 0.99 entries/cycle | 0.9943 | `make test` (`test-top-perf-64b`) |
| Same run, whole output | no target | 0.962 | `make test` (`test-top-perf-64b`) |
| Refills asked for with their leaf already dry, same run | no target | 13.5% | `make test` (`test-top-perf-64b`) |
| Job start to first output write, same run | 24,000 cycles | 21,992 | `make test` (`test-top-perf-64b`) |
| AR handshake to the next AR of the same ID, mean, same run | 517 cycles budgeted | 512.1 cycles | `make test` (`test-top-perf-64b`) |
| Merge rate in the steady-state window, 32-byte entries | 0.99 entries/cycle | 0.9980 | `make test` (`test-top-perf-32b`) |
| Merge rate in the steady-state window, 16-byte entries | 0.99 entries/cycle | 0.9981 | `make test` (`test-top-perf-16b`) |
| Job start to first output write, 16- and 32-byte runs | 24,000 cycles | 21,541 and 21,515 | `make test` (`test-top-perf-16b`, `test-top-perf-32b`) |
| Rate of a run drained alone, every key equal across 4,096 runs, last 384 entries | stated limit about 0.016 | 0.0165 (16-byte entries) | `make test` (`test-top-pool_equal_16b`) |
| Same, last 576 entries, every key equal or presorted disjoint runs, 64-byte entries | stated limit about 0.016 | 0.0147 (missed) | `make test` (`test-top-fcst_equal_64b`, `test-top-fcst_presorted_64b`) |
| Merge rate, 200 and 64 runs of random keys, 64-byte entries, steady-state window | no target | 0.759 and 0.274 | `make test` (`test-top-fcst_random_200`, `test-top-fcst_random_64`) |
| Merge rate, 64 presorted disjoint runs of 24 64-byte entries | no target | 0.020 | `make test` (`test-top-merge_disjoint`) |
| Merge rate, 4,096 runs of six 16-byte entries over three distinct keys | no target | 0.251 | `make test` (`test-top-merge_few_keys`) |
| Forecast tree picks per cycle, requests over 4 and 16 groups, `LEVELS` 12 | one every two cycles from 4 groups | 0.163 (missed) and 0.519 | `make test` (`test-forecast-rate`) |
| Cycles at the payload pool's admission limit, 4,096 runs of 64-byte entries with split keys and W ready 25% of the time | reached (cover point) | 68,602 | `make test` (`test-top-pool_limit_64b`) |
| Merge tree alone, 4,096 always-ready leaves | 0.99 entries/cycle | 1.000 | `make test` (`test-tree-rate`) |
| Stall predictor hold rate | under 0.005 | 0 | `make test` (`test-tree-rate`) |
| Merge tree alone in local mode, 8 tiles, always-ready leaves, tiles 1 to 6 | 0.99 entries/cycle | 0.9899 (missed) | `make test` (`test-tree-local-rate`) |
| Merge tree, every key under one channel of deep cell k, cells 1 to 7 | cycle model's depth-8 figure less 0.01 (0.3651 to 0.9900) | 1.0000 to 0.9951 for cells 1 to 5, 0.7155 and 0.3702 for cells 6 and 7, all met | `make test` (`test-tree-deep-rate`) |
| Read beats accepted per cycle under random R interleaving | 0.99 | 0.9914 to 0.9917 | `make test` (`test-read`) |
| Run formation over 32 tiles, 64-byte entries, 262,144 entries, whole output | 0.85 entries/cycle | 0.9350 | `make test` (`test-top-rf-perf-64b`) |
| Same with 16-byte entries | 0.85 entries/cycle | 0.9485 | `make test` (`test-top-rf-perf-16b`) |
| Last AXI response to idle with checkpoint, 4,096 runs, third `SLVERR` on run 4095 | 4,096 cycles | 1,464 (`CKPT_CYCLES` 1,466) | `make test` (`test-top-ckpt_slverr_4095`) |
| Same, preempt with 128 output bursts of 16-byte entries awaiting B | 4,096 cycles | 822 (`CKPT_CYCLES` 824) | `make test` (`test-top-ckpt_budget_preempt`) |
| Same, resumed job whose final output B never comes, from its time-out | 4,096 cycles | 705 (`CKPT_CYCLES` 704) | `make test` (`test-top-ckpt_wr_timeout`) |
| RTL lines and branches hit by the tests, merged | 90% each | 98.40% and 97.82% | `make coverage` |
| Cover points hit | all 170 | 169, with `UNSUPPORTED` (which this build cannot produce) excluded with its reason | `make coverage` |
| Mutant rows killed or proved equivalent | every row, at most two waived | 59 killed and 5 proved of 66, M03 and M28 waived | `make mutants` |
| Clock, ASAP7 slow corner, whole block before placement | 450 MHz (2,222 ps) | worst register path -574.6 ps (295 failing endpoints, all load-bound, in tree levels 5, 7, 8 and 12 and the run former), on the RTL before the timing changes listed under the known issues | `make synth` |
| Same, tree levels 5, 8 and 11 alone, inputs from registers | 450 MHz (2,222 ps) | 191.0, 629.8 and 57.9 ps | `make synth SYN_TOP=ibs_tree_level_syn` (`doc/implementation.rst`) |
| Same, tree level 12 alone | 450 MHz (2,222 ps) | -264.6 ps (7 endpoints in the cell, missed) | `make synth SYN_TOP=ibs_tree_level_syn` |
| Same, 256-way build (the layout configuration) | 450 MHz (2,222 ps) | worst register path -640.4 ps, on older RTL | `make synth SYN_LEVELS=8` |
| Layout of `rf_gab` (256-way build) at 450 MHz, WC and BC | no negative slack, every net routed, no DRC violation | setup 374.7 and 873.3 ps, hold 82.5 and 12.6 ps, all 14,704 nets routed, no DRC violation, met | `make pnr PNR_UNITS=rf_gab`, `make pnr-report` |
| Layout of `tree_cell_1` | same | setup 25.9 and 286.6 ps, hold 73.1 and 9.2 ps, all 10,770 nets routed, no DRC violation, met | `make pnr PNR_UNITS=tree_cell_1` |
| Layout of `tree_cell_2` | same | setup 32.2 and 296.4 ps, hold 49.4 and -0.7 ps, all 10,614 nets routed, no DRC violation (BC hold missed by 0.7 ps) | `make pnr PNR_UNITS=tree_cell_2` |
| Layout of `tree_cell_3` | same | setup 28.5 and 268.1 ps, hold 61.2 and 6.2 ps, all 10,972 nets routed, no DRC violation, met | `make pnr PNR_UNITS=tree_cell_3` |
| Layout of `tree_store_1` | same | global routing only: setup 171.7 and 350.9 ps, hold 79.0 and 11.6 ps. Detailed routing killed at 14.7 GB on a shared machine | `make pnr PNR_UNITS=tree_store_1` |
| Layout of `staging_keys` | same | stopped in clock tree synthesis after hold repair (setup 494.4 and 971.1 ps after detailed placement) | `make pnr PNR_UNITS=staging_keys` |
| Layout of `key_norm` | same | global routing only: setup 771.0 and 1,049.1 ps, hold 51.1 and 0.2 ps | `make pnr PNR_UNITS=key_norm` |
| Layout of the other units | same | not run | `make pnr` |
| Error and recovery: each of `PAY_ECC`, `KEY_ECC`, `FREE_ECC`, `FCST_PARITY`, `TREE_PARITY` and `TREE_TABLE` planted mid-merge at 64 and 16 bytes, then a clean job without reset | record, committed output and the next job exactly as the model gives | 12 of 12 cases pass | `make test` (`test-top-err_*`) |

`make test` runs 208 targets. Those listed in `dv/known_issues.txt` fail
with the reasons given there and do not fail the run.

## Known issues

- Full-size timing is not closed after two attempts. The latest full-size
  synthesis (`make synth`) fails the 2,222 ps period before placement by
  574.6 ps, with 295 failing endpoints, all load-bound, in tree levels 5, 7,
  8 and 12 and the run former. Since then the tree stores read their banks
  from registered channel copies, the stall predictor releases from a
  register, the leaf reads and writes its run tables through registers and
  the run former registers its buffer write. Unit syntheses of tree levels 5,
  8 and 11 now pass (191.0, 629.8 and 57.9 ps). Tree level 12 still fails by
  264.6 ps in its cell (7 endpoints, `avail_run_q` to the wake and dequeue
  copies), and the full-size run has not been repeated on the new RTL
  (`doc/implementation.rst`).
- The layouts are not finished, and the ones below were made on the RTL
  before the current timing changes and unit splits. `make pnr` now
  has 47 units of the 256-way build, each under 50,000 cells after the splits
  of the sorting network, the read sums and tags, the payload banks, the
  checkpoint tables, the level-3 and level-4 stores and the output side
  (`doc/implementation.rst`). `rf_gab`, `tree_cell_1` and `tree_cell_3` meet
  every release criterion. `tree_cell_2` is routed and misses only hold at
  BC, by 0.7 ps, in a run made before the 10 ps hold margin. `tree_store_1`
  reached global routing with positive slack, and its detailed routing was
  killed at 14.7 GB while a second layout and a CI run shared the machine.
  `staging_keys` stopped in clock tree synthesis after a hold repair of
  21,925 buffers (the fake macros' clock pins arrive 134 ps late), and
  `key_norm` reached global routing in an earlier run. `tree_store_2` was
  stopped in detailed routing, and the other 39 units have not been run.
- The gate-level checks of the 256-way netlist (`make gate-reset` in Icarus,
  `make gate-merge` in Verilator) have not run. Both builds of the
  1,731,833-cell netlist of `make synth SYN_LEVELS=8` stopped at a 12 GB
  memory cap (12.6 GB and 12.5 GB), and they have not been tried with more
  memory on a machine of their own. `make gate-merge-rtl GATE_ASAP7=1` passes
  on the RTL with the macro tiling and models.
- In the read scheduler the RID lookup of the outstanding mask stays 128:1 so
  that an ARID returns in the cycle of its `RLAST` (`doc/read_sched.rst`).
- The unbounded forecast-tree proof (`formal-forecast-once`, `forecast_once.sby`)
  is undecided since the tree keeps dry runs in forecast order with a FIFO
  fallback. The bound checker and the unit and top-level benches check the
  same properties, and `formal-forecast-live` passes (`doc/staging.rst`).
- The forecast tree sustains a pick every two cycles only with requests over
  16 groups (0.519). With four groups it gives 0.163 picks per cycle at
  `LEVELS` 12 (`test-forecast-rate`), because each pick passes its group over
  for 2 x (`LEVELS` - 4) + 9 cycles until its replay has passed the minimum.
  Four groups can reach the stated rate only with a faster replay or more
  than one clear per group in flight, which is an architecture change.
- The merge tree alone in local mode drains tiles 1 to 6 at 0.9899 against
  0.99 (`test-tree-local-rate`). Each tile drains at 0.9993, and about 79
  cycles are lost at each switch of halves while the deep cells finish the
  fill of the other half (`doc/tree.rst`). Run formation at the top level
  meets 0.85.
- A run drained alone (every key equal, or presorted disjoint runs) is merged
  at 8 entries per read round trip, which takes the 500-cycle latency plus
  about 44 cycles, so `test-top-fcst_equal_64b` and
  `test-top-fcst_presorted_64b` measure 0.0147 against the stated 0.016.
- The pool proof (`make formal-pool`) is bounded at 12 cycles with 8 lines,
  and its progress part covers the free-line supply, not the admission order
  or the rule that picks dry runs without the room check.
- After an uncorrectable count word the run's later entries carry offsets
  counted on from the bad word, but their lines are never issued. A burst
  whose write-manager data word is uncorrectable has already issued its AW,
  so it is sent with its strobes cleared rather than held back
  (`doc/output.rst`).
- `.ci/run` took 98 minutes in its latest whole run, beside two unit
  layouts, against the half hour it aims at. That run failed
  `coverage-report` only because a coverage exclusion still named the job
  engine's state machine at its old file. With the exclusion moved,
  `make coverage-report` on the same counters passes.
