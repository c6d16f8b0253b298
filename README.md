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
        bft_wl: erase counts from the bft_sbt age sweep, wear-leveling and drain
        victims named to bft_gc, the retired-die mask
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
  rule 6 with a read fence, host pacing by credits and pool floors, and a
  minimum gain per victim, so GC comes to rest when no victim frees enough.
- Superblock summaries: every data superblock carries its own P2L in its last
  positions, written from one of two P2L areas per stream.
- Die scheduler with 64 queues of 16 entries, reads ahead of programs,
  suspend and resume limits, a starvation bound, urgent journal groups and a
  host/GC share.
- Journal of 64-bit records in 4 KiB units with a durable prefix, FLUSH and
  config durability, reissue after a journal program failure, incremental
  checkpoint rounds with a directory, SBT and config snapshots and alternating
  root candidates, reclaim of the oldest closed map/journal superblock once
  two rounds have rewritten its live pages, and a REPLAY that rebuilds the
  map, the superblock table and the configuration from the newest root and
  the journal after a cut, or formats a drive without a valid root.
- NS_CREATE, NS_RESIZE, NS_DELETE, GC_TUNE and STREAM_MAP commit at epoch
  boundaries with a config record in the journal and wait for no command. A
  shrink or a delete is unmapped in the background through the trim engine,
  after every older command, and its extents are freed once that unmap is
  durable. CHECKPOINT reports its start and its root.
- A capacity rule: the block computes the largest user capacity that lets GC
  always make progress (held superblocks and a spare that guarantees the GC
  gain), refuses NS_CREATE, a grow, GC_TUNE and DIE_RETIRE past it with
  NO_CAPACITY, holds host commands off while USER_CAPACITY breaks it, and
  write-protects WRITEs and TRIMs at a floor below it while READs go on.
- The free pool hands superblocks out by erase count: host, hot GC and
  map/journal streams take the least worn, the cold GC stream the most.
- Static wear leveling from a tap on the superblock table's age sweep: when
  the erase-count spread passes a threshold, the coldest CLOSED superblock is
  named to GC as a victim, at a register-set rate. Grown bad blocks and
  retired superblocks are counted.
- DIE_RETIRE commits at an epoch boundary: superblocks opened after it leave
  the die out, open ones are padded to their close, and every CLOSED
  superblock with units on the die is drained through GC, followed by a full
  checkpoint round. The retired mask is in the
  config snapshot and survives power cycles, and the operation completes once
  the drain is done.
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
the top-level list on one pool of CPU slots and prints a closing
`N passed, M failed` line. The top-level harness counts line, branch and
cover-point coverage, so `make coverage` afterwards only merges and reports
what the tests left. `.ci/run` installs what is missing and runs four timed
stages: the test command, `make coverage`, `make formal` (five SymbiYosys
proofs, side by side) and `make mutants mutants-eqv`.

Outside CI: `make model` (Murphi models, needs the `rumur` package),
`make measure` (the union of the `measure-*` targets, each of which fails on a
crash, a missing figure or a missed target), `make soak` (the power-cut soak
on three seeds), `make synth` (Yosys and OpenSTA on ASAP7, see
`doc/synthesis.rst`) and `make pnr` (the stock OpenROAD flow, unit by unit,
see below). The harness is run directly as, for example,

```
build/sim/bressay_sim --geom small --workload randwrite --fills 2 --seed 11 --report wa
build/sim/bressay_sim --workload mixed70 --reconfig-every 100000 --powercuts 50 --seed 3
```

Verilator 5.052, Yosys with slang, slang, SymbiYosys with yices, g++ and
Python 3 are needed, and the OpenROAD flow scripts with ASAP7 for `synth`
and `pnr`.

## Measured results

Small geometry, default NAND times, no backpressure, as printed by the make
target named in each row.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| map-cache hit to m_nand READ header, idle die | 22 cycles | at most 24 | `make measure-latency` |
| translated READ commands, 90% hits, 220-cycle DDR | 1.15 cycles each | at most 4 | `make measure-read` |
| translated WRITE commands, 90% hits, 220-cycle DDR, short NAND times (tPROG 200) | 2.32 cycles each | at most 4 | `make measure-write` |
| translated mixed 70/30 commands, same conditions | 1.44 cycles each | at most 4 | `make measure-mixed` |
| sequential 4 KiB READs in one granule, QD 64 | 1.00 cycle each | at most 4 | `make measure-read` |
| s_cmd to map-cache request of a READ | 6 cycles | about 6 | `make unit-cmd_in` |
| map cache at 90% hits, 220-cycle DDR, reads only | 0.83 operations a cycle | at least 0.25 | `make unit-mapc` |
| map cache at 90% hits, 220-cycle DDR, UPDATE and CAS only | 0.70 operations a cycle | at least 0.5 | `make unit-mapc` |
| victim selection, idle index | 15 cycles | bounded | `make unit-sbt` |
| summary overhead, small geometry | 0.84% of programmed units | none | `make unit-wbuf_alloc` |
| FLUSH after 64 random writes, median | 19,452 cycles | none | `make measure-flush` |
| journal bytes per host unit, FLUSH every 256 commands | 21.3 | none | `make measure-journal` |
| REPLAY rebuild, small geometry (34 extents, 136 journal units) | 3.59 million cycles | none | `make unit-jrnl` |
| GC model WA, randwrite, 2 fills, seed 11, greedy | 1.211 | reference | `make measure-wa-greedy` |
| block WA, greedy | 1.686 over the second fill against the model's 1.422 for the same fill, 1.186 x model, on the RTL before the map/journal reclaim and the GC victim rule (missed); cost-benefit not run | at most 1.10 x model | the command of `make measure-wa-greedy`, run directly |
| p99.9 latency rise during a commit, longest commit, mixed 70/30 | p99.9 36,237 cycles for commands accepted during commits against 98,756 in the same run without reconfiguration, so no rise; longest commit 29,378 cycles | at most 4,096 and 50,000 cycles | `make measure-reconfig` |
| synthesis, whole design at 575 MHz, slow corner | 1,136,289 cells, 786 macros, 482,558 um2, worst slack -1,672 ps (11,699 failing endpoints) | slack 0 | `make synth` |

The synthesis row comes from a run on the RTL of this tree, and
`doc/synthesis.rst` has the per-unit figures and the runs before. The formal proofs (`make
formal`) pass: the relocation compare-and-swap on the map cache's data path,
bounded at depth 8, and the epoch commit of `bft_cfg` by k-induction
(`doc/formal.rst`).

Test status (`make test`): every unit testbench passes. Of the 68 top-level
tests, the 7 listed in `dv/tests/cases/top_known.list` are known to fail, for
the reasons given there and below, and the others pass. The Murphi models (`make model`,
outside CI) run clean, each in under four minutes. Every one of the 30 mutants
has a verdict from a `make mutants` run (two proved equivalent by
`make mutants-eqv`, one waived in `dv/mutants/waivers.md`), and every unit's
share is in CI.

## Known issues

| item | reason |
| --- | --- |
| GC stalls host writes at the pool floors with four streams and after a drain | on the small test pool (15 superblocks of 508 data units, a 4,096-unit namespace) `dr01_pacing_stop` (four host streams open) and three of the `dr20_retire_*` tests after a die is drained stall with FREE_SBS 0 to 3. With four streams the dead units sit in the open host superblocks while the closed ones are nearly full, and one stream short of room stops the in-order write queue for every stream; per-stream admission would need a write queue per stream. After a drain the closed superblocks hold about as many valid units as a seven-die layout has positions, so victims free little (`dv/tests/known_failures.txt` has each case) |
| three DIE_RETIRE top tests end in pool-floor stalls | the operation, its drain and its completion work (`wl_retire_errors`, `dr19_retire_walk_cut`), and `dr20_retire_victim` passes whole, the die made unreadable across a power cycle included. In `dr20_retire_root` the drain of the root die completes and, with the die made unreadable, REPLAY recovers every flushed write, before host writes stall at the pool floors; `dr20_retire_io` and `dr20_retire_cut` stall before the die is made unreadable. One earlier run showed the newest root on the retired die during a CHECKPOINT after the drain |
| NS_RESIZE commit over 50,000 cycles in `commit_busy` | 113,278 cycles: about 58,800 wait for the bank sync behind an older-epoch WRITE held in the command front end while pacing stops writes, and about 54,400 for the config record to become durable, of which about 33,000 pass with nothing made durable. Holding `s_cmd_ready` for a WRITE while the write queue has no credit would remove the first part |
| static wear leveling too slow in `wl_static_skew` | the hot writes complete, but after 4,096 hot units the erase counts span 1 to 10 against the test's bound of the threshold (4) plus a margin of 4, so the coldest superblock is not moved soon enough |
| `wl_grown_bad` audit | background work does not stop through the six attempts of its phase 1 audit, so the count comparison is torn; it passed with the GC victim rule alone and fails since the parked map/journal superblock counts inside the reserve |
| WA target missed | the command of `make measure-wa-greedy`, run directly, gave block WA 1.686 over the second fill against the model's 1.422, 1.186 times the model where the target is 1.10. That was before the map/journal reclaim and the GC victim rule, and it was not run again; `measure-wa-cb` was not run |
| map/journal reclaim rate | one reclaim frees one map/journal superblock per two rounds, so a stream that fills superblocks faster (many FLUSHes during long rounds) keeps more than `MJ_RECLAIM` closed until it slows down (`doc/unit_jrnl.rst`, Map/journal reclaim) |
| timing at 575 MHz | `make synth` of the whole design gives a worst slack of -1,672 ps (`doc/synthesis.rst`). Its worst path, from `bft_wbuf` into the `bft_mapc` AXI engine, is mostly one unbuffered inverter with 66 loads (2,061 ps), which synthesis does not repair; the run before gave -868 ps. After two attempts `bft_wbuf` (-1,104 ps at its previous-value RAM addresses) and `bft_mapc` (-884 ps, one-stage way compare; -544 ps in its MSHR retry) still fail. `bft_sched`, `bft_trim` and `bft_csr` now meet the clock. `bft_alloc` (-397 ps), `bft_sbt` (-109 ps), `bft_cmd_in` (-101 ps), `bft_jrnl` (-81 ps), `bft_gc` (-66 ps) and `bft_cfg` (-51 ps) fail in the whole design and have had one attempt there |
| coverage cover points and CI | `make coverage` gives 92.9% of line and branch points over the passing top tests, above the 90% target, but fails because 29 of 173 cover points are never hit (`doc/verification.rst`, Coverage); it ran on a build from before the map/journal reclaim and takes about 95 minutes, so it is not in CI. Layout (`make pnr`) has not been run |
| files past the 600-line guide | `bft_alloc.v`, `bft_cfg.v` and `bft_jrnl.v`, each over 1,300 lines, about a third to a half of them logic; `bft_cfg.v` holds the operation state machine that the epoch proof and its checkers follow state by state |
| REPLAY loads closed superblocks without their summaries | the SBT snapshot has no room for them, so GC relocates every closed superblock found by REPLAY with a map scan |
| free pool hands out low-erase superblocks only until GC erases | the high bitmap fills only from GC erases above the mean |
| map-cache fill row check (model rule 21) is not reached in simulation | the unit testbench's DDR model returns one ID's reads in order, so a fill never lands while passes on its victim are stalled; the pipeline model checks the rule |
| mutant 5 waived | reset value that is never read; its bounded proof did not finish |
| config table compaction and unmap waits cost queue time | a create or grow that finds no room at the top of the packed extent table packs it first (about 4,096 cycles); an NS_RESIZE or NS_DELETE behind an unreleased shrink of its namespace waits at the head of the config queue |
