# Ironbridge-Sort

Ironbridge-Sort is a stable merge-sort engine that merges up to 4,096 sorted
runs of 16-, 32- or 64-byte entries in one pass, between two 512-bit AXI4
ports. Keys of up to four columns are normalized into 132-bit unsigned keys on
arrival, merged by a twelve-level tree of shared cells, and the payload is
fetched from SECDED-protected staging as each key leaves the root.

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
            | ARID pool   |<-------| payload + |      | 12   |         +---------+       +-----------+ +------------+
            +-------------+ refill | key slots |<-----+ cells|   payload  |
                                   +-----------+  pops+------+<-----------+
```

## Features

- Merge of up to 4,096 sorted runs at one entry per cycle, stable on (key, run index).
- Entries of 16, 32 or 64 bytes with up to four key columns: unsigned and two's-complement
  integers, IEEE 754 binary32 and binary64 (with -0.0 equal to +0.0 and NaN last), and byte
  strings, each ascending or descending with an optional null bit.
- Submission, completion and error-log rings in memory, a doorbell and a level interrupt.
- SECDED on staging payload and key slots, parity on tree FIFOs.
- Input order, output order, entry counts and an order-independent CRC-64 checksum checked
  end to end.
- Up to 128 read bursts in flight with per-burst ARIDs, `SLVERR` retry and response timeouts.

The run former, the checkpoint manager and the resume job are specified in
`doc/interface.rst` but not built yet; see the known issues.

## Layout

| Folder | Contents |
| --- | --- |
| `rtl/` | SystemVerilog sources and `.f` file lists (`rtl/ibs.f` is the whole block) |
| `dv/` | reference model, testbenches, bound checkers, formal harnesses, mutants, test cases |
| `doc/` | interface specification, unit pages, design review, verification |
| `syn/` | synthesis and elaboration scripts |
| `sw/` | C register header |

## Building and testing

You need Verilator 5.052, slang, Yosys 0.69 with `read_slang`, SymbiYosys and
Python 3 with NumPy. The test command is

```
make lint test elab
```

and `.ci/run` runs it together with `make mutants`. `make formal` runs the
SymbiYosys proofs.

## Results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Merge rate, 4,096 runs, 64-byte entries | 0.99 entries/cycle | not measured yet | `make test` |
| Job start to first output write | 24,000 cycles | not measured yet | `make test` |
| Merge rate, 16-byte entries | 0.99 entries/cycle | not measured yet | `make test` |
| Run formation over 32 tiles | 0.85 entries/cycle | not built | |
| Fatal error to idle with checkpoint | 4,096 cycles | not built | |
| Clock, ASAP7 slow corner | 450 MHz | not run | `make pnr` |

## Known issues

See `dv/known_issues.txt` for failing tests and the list below for missing
features and unmet targets.
