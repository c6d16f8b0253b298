# Bressay-FTL

Bressay-FTL is a hardware flash translation layer for a 7.68 TB datacenter
NVMe SSD, written in Verilog-2005. It keeps a page-level map of 4 KiB units
for up to 32 namespaces over 64 NAND dies, holds the 7.5 GB map in DDR behind
a 256 KiB on-chip cache, keeps up to 1,024 commands in flight, and makes every
acknowledged write durable through a map-delta journal and incremental
checkpoints. It moves addresses and buffer handles, never data.

```
            s_cmd    m_cpl                  s_cfg   s_apb  irq
              |        ^                      |       |     ^
              v        |                      v       v     |
        +-------------------+  translate  +---------+  +---------+
        |    bft_cmd_in     |<----------->| bft_cfg |  | bft_csr |
        | tags, tracker,    |             +---------+  +---------+
        | flush, read pool  |  trims  +----------+          |
        +-------------------+-------->| bft_trim |          |
           | LOOKUP/UPDATE  ^         +----------+          |
           v                | results     |                 |
        +-------------------------------------+  records  +----------+
        |              bft_mapc               |---------->| bft_jrnl |
        |  8-way map cache, 32 MSHRs, row buf |<----------| journal, |
        +-------------------------------------+   COPY    | ckpt,    |
           ^ CAS      | results       |                 | roots    |
           |          v               |                 +----------+
        +----------+  slots  +-----------+  take/close  +---------+
        | bft_wbuf |-------->| bft_alloc |<------------>| bft_sbt |
        | slots,   |<--------| streams,  |              | counts, |
        | flips    |  flips  | groups    |              | pool    |
        +----------+         +-----------+              +---------+
                                  | programs   reads, erases |
                                  v                          v
        +-------------------------------------------------------------+
        |  bft_sched: 64 die queues, suspend, urgency, channel arbiters|
        +-------------------------------------------------------------+
                 | m_nand[0..7]                ^ s_nstat[0..7]
                 v                             |
        bft_ddr_arb merges bft_mapc, bft_alloc and bft_jrnl onto m_axi (DDR5)
```

## Features

- Host commands READ, WRITE, TRIM and FLUSH on a 128-bit descriptor stream,
  with completions, per-unit read records (NAND, HIT, ZERO, media error) and
  buffer releases on a 64-bit record stream.
- 1,024-tag table, namespace bounds checks in the command's epoch, a granule
  tracker that orders overlapping commands at about one cycle per command, an
  active-trim table, four flush generations with granule filters, and a
  1,024-entry read pool with per-die lists so that a full die queue never
  blocks reads of other dies.
- Map cache of 256 KiB in 64-entry segments, 8 ways, 32 MSHRs, whole-row
  access with a merging row buffer, non-allocating GC and trim accesses, and
  checkpoint copies that replace buffer-resident entries by their previous
  values.
- 4,096 write-buffer slots with the previous-value chain and flips by
  compare-and-swap, so valid counts stay exact.
- Eight open superblocks (four host streams, two GC streams, map/journal,
  spare) with die and plane striping, multi-plane program groups, bad-block
  skipping, padding on FLUSH and on a timeout, P2L logging and program-failure
  recovery.
- Superblock table with valid counts, erase counts, bad maps and a free pool
  that erases a superblock before handing it out.
- Die scheduler with 64 queues of 16 entries, reads ahead of programs,
  suspend and resume limits, a starvation bound, urgent journal groups and a
  host/GC share.
- Journal of 64-bit records in 4 KiB units with a durable prefix, FLUSH and
  config durability, reissue after a journal program failure, incremental
  checkpoint rounds with a directory, SBT and config snapshots and alternating
  root candidates, and a REPLAY that formats the drive.
- NS_CREATE and STREAM_MAP commit at epoch boundaries with a config record in
  the journal. CHECKPOINT reports its start and its root.
- APB registers, 64-bit event counters, interrupts and a debug window used by
  the testbench audit. The register header is `sw/include/bft_regs.h`.

## Layout

| folder | content |
| --- | --- |
| `rtl/` | the RTL, one folder per unit, shared definitions in `rtl/include`, file list `rtl/bft.f` |
| `dv/unit/` | unit testbenches (C++ and Verilator) with their reference models |
| `dv/sim/` | `bressay_sim`, the top-level harness with device models and the reference model |
| `dv/sva/` | bound SystemVerilog checkers |
| `dv/model/` | Murphi models of the map protocol and the map-cache pipeline |
| `dv/tests/cases/` | top-level test lists |
| `dv/mutants/` | the mutant table |
| `doc/` | specification and design documents (reStructuredText) |
| `syn/` | elaboration check, OpenROAD flow configuration and constraints |
| `sw/include/` | register header |

## Running

The test command is

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the design, `make elab` has
Yosys elaborate the whole design and fail on any latch, combinational loop,
undriven or multiply driven net, and `make test` runs every unit testbench and
the top-level tests and prints a closing `N passed, M failed` line. Other
targets: `make model` (Murphi models, needs the `rumur` package), `make
mutants`, `make measure`, `make synth` and `make pnr`. The harness is run
directly as, for example,

```
build/sim/bressay_sim --geom small --workload randwrite --ops 20000 --seed 11 --report latency
```

Verilator 5.052, Yosys with slang, slang, g++ and Python 3 are needed.
`.ci/run` installs what is missing and runs the test command.

## Measured results

Small geometry, default NAND times, no backpressure, as printed by the make
target named in each row.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| map-cache hit to m_nand READ header, idle die | 19 cycles | at most 24 | `make measure` |
| translated READ commands, 90% hits, 220-cycle DDR | 1.95 cycles each | at most 4 | `make measure` |
| sequential 4 KiB READs in one granule, QD 64 | 1.00 cycle each | at most 4 | `make measure` |
| s_cmd to map-cache request of a READ | 6 cycles | about 6 | `make unit-cmd_in` |
| same-granule WRITEs at QD 64 (unit testbench) | 1.96 cycles each | at most 4 | `make unit-cmd_in` |
| map cache at 90% hits, 220-cycle DDR (40% UPDATE mix) | 0.41 operations a cycle | 0.25 for reads, 0.5 for writes | `make unit-mapc` |
| FLUSH after 64 random writes, median | 18,403 cycles | none | `make measure` |
| journal bytes per host unit, FLUSH every 256 commands | 21.3 | none | `make measure` |
| NAND units programmed per host unit, no GC | 1.16 | none | `make measure` |
| GC model WA, randwrite, 2 fills, seed 11 | 1.211 | reference | `make measure` |
| block WA | not measurable, GC not built | at most 1.10 x model | `make measure` |
| p99.9 latency rise during a commit, commit time | not measured, reconfiguration runs not built | 4,096 and 50,000 cycles | none |

Test status (`make test`): every unit testbench passes, and 30 of the 31
top-level tests pass. The Murphi models (`make model`, outside CI) run clean
in under three minutes. Of the 30 mutants, 26 were seen killed by their
tests in a full `make mutants` run, rows 9 and 22 were rerun after
testbench fixes (row 9 killed, row 22 still without a verdict), two are
proved equivalent (`make mutants-eqv`) and one is waived
(`dv/mutants/waivers.md`).

## Known issues

| item | reason |
| --- | --- |
| GC, wear leveling and DIE_RETIRE are not built | GC_TUNE and DIE_RETIRE complete UNSUPPORTED; the tied-off ports of `bft_top` are their interfaces |
| top test `pool_exhausted` fails | without GC nothing refills the free pool, so host writes stall once it is exhausted |
| WA target not measured | needs GC |
| NS_RESIZE and NS_DELETE are not built | they complete UNSUPPORTED |
| REPLAY only formats | the rebuild from a root and power-cut recovery are not built; `--powercuts` and `--reconfig-every` are refused by the harness |
| reconfiguration latency and commit-time targets not measured | need the reconfiguration runs, which need the config operations above |
| map-cache throughput for an all-write stream | 0.41 operations a cycle at 90% hits, short of the 0.5 a write-only stream at one command every 4 cycles needs; reads meet the target |
| superblock summary units at close are not written | the P2L area of an open superblock stays in DDR only until its stream opens the next one |
| oldest map superblock is not reclaimed by checkpoint rounds | not built |
| checkpoint scan stops at the user capacity in extents | namespaces whose last extent lies above it are not checkpointed |
| journal and allocator DDR write errors are not reported | only map-cache AXI errors set the fatal status |
| free pool hands out low-erase superblocks only | superblocks enter the pool only at format, so the cold GC stream's high-erase choice has nothing to pick |
| formal proofs, coverage and `make pnr` are not run | they join once every unit runs at the top level; the ORFS configuration is in `syn/` |
| Murphi counterexamples as directed tests | `doc/model_checking.rst` lists them; those for parts not built are in the test plan |
| mutant 5 waived | reset value that is never read; its bounded proof did not finish |
| the write-buffer and allocator share of the mutants is not in CI yet | with row 22 (a reset fault in the map/journal position logic of `bft_alloc`) the write-buffer testbench ran for over ten minutes without a verdict; CI runs every other unit's share and the equivalence proofs |
| `bft_mapc.v` and `bft_alloc.v` exceed the 600-line guide | about half of each is port list and instance wiring |
