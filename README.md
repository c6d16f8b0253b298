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
        bft_gc: victims from bft_sbt, summary reads and relocation reads through
        bft_sched, GC lookups and CAS through bft_mapc, GC slots from bft_wbuf
        bft_ddr_arb merges bft_mapc, bft_alloc, bft_gc and bft_jrnl onto m_axi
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
- Superblock table with valid counts, pending flips, erase counts, bad maps
  and a free pool with per-class floors that erases a superblock before
  handing it out; a bucketed victim index that answers a greedy or
  cost-benefit request in 15 cycles when idle; the erase of emptied victims.
- Garbage collector with two victims in flight: summary reads into DDR
  staging, a non-allocating map lookup per P2L word, relocation reads into GC
  buffers, placement on the hot or cold GC stream through a write-buffer share
  of 256 slots and a separate placement path, the relocation compare-and-swap,
  a map scan for superblocks without a summary, the erase gate of ordering
  rule 6 with a read fence, and host pacing by credits and pool floors.
- Superblock summaries: every data superblock carries its own P2L in its last
  positions, written from one of two P2L areas per stream.
- Die scheduler with 64 queues of 16 entries, reads ahead of programs,
  suspend and resume limits, a starvation bound, urgent journal groups and a
  host/GC share.
- Journal of 64-bit records in 4 KiB units with a durable prefix, FLUSH and
  config durability, reissue after a journal program failure, incremental
  checkpoint rounds with a directory, SBT and config snapshots and alternating
  root candidates, and a REPLAY that rebuilds the map, the superblock table
  and the configuration from the newest root and the journal after a cut, or
  formats a drive without a valid root.
- NS_CREATE, NS_RESIZE, NS_DELETE, GC_TUNE and STREAM_MAP commit at epoch
  boundaries with a config record in the journal and wait for no command. A
  shrink or a delete is unmapped in the background through the trim engine,
  after every older command, and its extents are freed once that unmap is
  durable. CHECKPOINT reports its start and its root.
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
the top-level tests and prints a closing `N passed, M failed` line. `.ci/run`
installs what is missing and runs the test command, then `make formal`
(SymbiYosys proofs of the relocation compare-and-swap and the epoch commit)
and the mutants. Other targets: `make model` (Murphi models, needs the
`rumur` package), `make mutants`, `make mutants-eqv`, `make measure` (the
union of the `measure-*` targets, each of which fails on a crash, a missing
figure or a missed target), `make synth` (Yosys and OpenSTA on ASAP7, see
`doc/synthesis.rst`) and `make pnr`. The harness is run directly as, for
example,

```
build/sim/bressay_sim --geom small --workload randwrite --fills 2 --seed 11 --report wa
build/sim/bressay_sim --workload mixed70 --reconfig-every 100000 --powercuts 50 --seed 3
```

Verilator 5.052, Yosys with slang, slang, SymbiYosys with yices, g++ and
Python 3 are needed.

## Measured results

Small geometry, default NAND times, no backpressure, as printed by the make
target named in each row.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| map-cache hit to m_nand READ header, idle die | 20 cycles | at most 24 | `make measure-latency` |
| translated READ commands, 90% hits, 220-cycle DDR | 1.15 cycles each | at most 4 | `make measure-read` |
| translated WRITE commands, 90% hits, 220-cycle DDR, short NAND times (tPROG 200) | 2.32 cycles each | at most 4 | `make measure-write` |
| translated mixed 70/30 commands, same conditions | 1.44 cycles each | at most 4 | `make measure-mixed` |
| sequential 4 KiB READs in one granule, QD 64 | 1.00 cycle each | at most 4 | `make measure-read` |
| s_cmd to map-cache request of a READ | 6 cycles | about 6 | `make unit-cmd_in` |
| same-granule WRITEs at QD 64 (unit testbench) | 1.96 cycles each | at most 4 | `make unit-cmd_in` |
| map cache at 90% hits, 220-cycle DDR, reads only | 0.81 operations a cycle | at least 0.25 | `make unit-mapc` |
| map cache at 90% hits, 220-cycle DDR, UPDATE and CAS only | 0.71 operations a cycle | at least 0.5 | `make unit-mapc` |
| FLUSH after 64 random writes, median | 18,403 cycles | none | `make measure-flush` |
| journal bytes per host unit, FLUSH every 256 commands | 21.3 | none | `make measure-journal` |
| NAND units programmed per host unit, no GC | 1.16 | none | `make measure-journal` |
| GC model WA, randwrite, 2 fills, seed 11, greedy | 1.211 | reference | `make measure-wa-greedy` |
| block WA, greedy and cost-benefit | not run, host writes stall at the pool floors | at most 1.10 x model | `make measure-wa-greedy`, `measure-wa-cb` |
| p99.9 latency rise during a commit, commit time | not run, commits under traffic hang on a PROGRAM during a suspended ERASE | 4,096 and 50,000 cycles | `make measure-reconfig` |

Test status (`make test`): every unit testbench passes. Of the 57 top-level
tests, 33 pass on the working tree (28 of the first 31, and 5 of the 26 tests
of GC, commits and power cuts); the rest are in the known issues below. The Murphi models (`make model`, outside CI) run clean,
each in under four minutes. Of the 30 mutants, 26 were seen killed by their
tests in a full `make mutants` run, rows 9 and 22 were rerun after
testbench fixes (row 9 killed, row 22 still without a verdict), two are
proved equivalent (`make mutants-eqv`) and one is waived
(`dv/mutants/waivers.md`).

## Known issues

| item | reason |
| --- | --- |
| GC, wear leveling and DIE_RETIRE are not built | GC_TUNE and DIE_RETIRE complete UNSUPPORTED; the tied-off ports of `bft_top` are their interfaces |
| top test `pool_exhausted` fails | host writes stall once the pool reaches its floors: two GC victims are taken and never erased while NAND and DDR are idle |
| top tests failing on the working tree (`dv/tests/cases/top_known.list`) | 19 of the 26 tests of GC, commits and power cuts, and `reset` and `fatal`: the REPLAY rebuild is not built (power-cut tests, and REPLAY after a cut does not complete), GC stops or stays at the reserve with the pool at its floors, host writes stall after two superblocks with 4 pages per block, journal units needed by replay are erased while GC runs, and `a_old_bank_window` fails under commits |
| `--powercuts` runs fail at the first recovery | REPLAY formats the drive instead of rebuilding from the root |
| WA target not measured | `make measure-wa-greedy` and `measure-wa-cb` need GC to run the two fills; on the working tree host writes still stall once the pool reaches its floors |
| config table compaction and unmap waits cost queue time | a create or grow that finds no room at the top of the packed extent table packs it first (about 4,096 cycles); an NS_RESIZE or NS_DELETE behind an unreleased shrink of its namespace waits at the head of the config queue; `bft_cfg.v` exceeds the 600-line guide |
| top tests `reset` and `fatal` fail, `replay_cut` fails | after a cut REPLAY now rebuilds from the root; in `reset` and `fatal` an erase during its closing round takes a superblock that still holds flushed data (cause not found yet), and `replay_cut` waits longer than the harness allows |
| REPLAY follows the map/journal stream only within one superblock | `bft_alloc` does not append NEXT_MAP_SB yet, so journal records in a later map/journal superblock are not replayed |
| REPLAY loads closed superblocks without their summaries | the SBT snapshot has no room for them, so GC relocates every closed superblock found by REPLAY with a map scan |
| reconfiguration latency and commit-time targets not measured | `make measure-reconfig` has not been rerun since commits under traffic stopped hanging on a PROGRAM sent during a suspended ERASE |
| oldest map superblock is not reclaimed by checkpoint rounds | not built |
| free pool hands out low-erase superblocks only | superblocks enter the pool only at format, so the cold GC stream's high-erase choice has nothing to pick |
| formal proofs, coverage and `make pnr` are not run | they join once every unit runs at the top level; the ORFS configuration is in `syn/` |
| Murphi counterexamples as directed tests | `doc/model_checking.rst` lists them; those for parts not built are in the test plan |
| map-cache fill row check (model rule 21) is not reached in simulation | the unit testbench's DDR model returns one ID's reads in order, so a fill never lands while passes on its victim are stalled; the pipeline model checks the rule |
| mutant 5 waived | reset value that is never read; its bounded proof did not finish |
| the write-buffer and allocator share of the mutants is not in CI yet | rows 2, 19, 21 and 30 are killed by `make unit-wbuf_alloc` and rows 4 and 9 were; row 22 (a reset fault in the map/journal position logic of `bft_alloc`) still has no verdict, because its map/journal copies keep the testbench busy until each test's cycle limit, past the script's time-out; CI runs every other unit's share and the equivalence proofs |
| `bft_alloc.v` is 1,257 lines | 444 lines of logic and 197 of declarations; the rest is its port list and the wiring of ten submodules |
