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

Small geometry, no backpressure, as printed by the make target named in each
row. A row marked "earlier RTL" was measured before the timing and capacity
changes of this tree and was not run again.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| map-cache hit to m_nand READ header, idle die | 23 cycles | at most 24 | `make measure-latency` |
| translated READ commands, 90% hits, 220-cycle DDR | 1.29 cycles each | at most 4 | `make measure-read` |
| translated WRITE commands, 90% hits, 220-cycle DDR, tPROG 200 | 2.89 cycles each | at most 4 | `make measure-write` |
| translated mixed 70/30 commands, same conditions | 1.64 cycles each | at most 4 | `make measure-mixed` |
| sequential 4 KiB READs in one granule, QD 64 | 1.00 cycle each | at most 4 | `make measure-read` |
| map cache at 90% hits, 220-cycle DDR: mixed, reads, UPDATE and CAS | 0.727, 0.728 and 0.679 operations a cycle | at least 0.25 and 0.5 | `make unit-mapc` |
| victim selection, idle index | 16 cycles | bounded (80) | `make unit-sbt` |
| capacity limit, small geometry, reset and tightest GC_TUNE | 198,016 and 211,344 units | rule of `doc/interface.rst` | `make unit-cfg` |
| capacity limit, default geometry, same | 2,209,536,000 and 2,225,002,752 units | same | `make unit-cfg` |
| NS_CREATE commit, small pool at its limit, QD 128 mixed traffic | 61,469 cycles (missed) | at most 50,000 | `make test` (commit_busy) |
| GC model WA, randwrite, 2 fills, seed 11, greedy, over the second fill | 1.4217 | reference | `make measure-wa-greedy` |
| block WA, greedy, same run | 1.6225, 1.141 x model (missed), on this tree before the erase-class pool | at most 1.10 x model | `make measure-wa-greedy` |
| block WA, cost-benefit | not run | at most 1.10 x model | `make measure-wa-cb` |
| p99.9 latency rise during a commit, longest commit, mixed 70/30 | no rise, longest commit 29,378 cycles (earlier RTL) | at most 4,096 and 50,000 cycles | `make measure-reconfig` |
| line and branch coverage of the top-level list | 95.7% (lines 100%, branches 94.9%), 168 of 175 cover points hit, 7 excluded with reasons | 90%, every point hit or excluded | `make coverage` |
| layout of `bft_ddr_arb` (4,857 cells, 413 um2) | every net routed, no DRC violation, setup/hold slack +22.9/+24.9 ps at WC and +194.1/+44.1 ps at BC | all met | `make pnr` |
| synthesis of the whole design at 575 MHz, slow corner | not run to its end on this tree; the earlier RTL gave 1,136,289 cells, 786 macros, 482,558 um2 and -1,672 ps | slack 0 | `make synth` |

`doc/synthesis.rst` gives the unit figures of this tree. The five formal
proofs (`make formal`) pass: the relocation compare-and-swap, bounded at depth
8; the epoch commit of `bft_cfg` by k-induction; the command order and FLUSH
rule of `bft_cmd_in`, bounded at depth 10; ownership of the write-buffer free
list and of the free superblock pool by k-induction; and the victim answer
bound, bounded at depth 24 (`doc/formal.rst`).

Test status: every unit testbench passes. Of the 78 top-level tests of the CI
list, the 2 in `dv/tests/cases/top_known.list` fail for the reasons given
there and below, and the others pass. The 2 tests of `make test-long` are
outside CI for their length, and both pass there (403 and 396 CPU-seconds on the harness without coverage). One `.ci/run` of this tree on the 8-core machine, with other builds running beside it, took 2,376 s: test 1,660 s, coverage 8 s, formal 357 s and mutants 351 s, using 227 CPU-minutes in all (`doc/verification.rst`, Continuous integration).

## Known issues

| item | reason |
| --- | --- |
| timing at 575 MHz | the whole design was not synthesized to its end on this tree (the run of the earlier RTL gave -1,672 ps). Each unit alone (`doc/synthesis.rst`): `bft_wbuf` +102 ps and `bft_gc` +114 ps now meet the clock. `bft_mapc` is at -151.5 ps after two attempts with its new structure (compare and select split, pass entry), on the MSHR read by index in the select stage. `bft_alloc` -794 ps (paths from the `reg_group_timeout` input through the group-timer load), `bft_jrnl` -320 ps (input-to-output CKPT_BASE address adds of the REPLAY walk), `bft_sbt` -200 ps (`take_ready` input to output), `bft_cfg` -187 ps (one unbuffered net on 32 macro pins, which the layout flow's repair would buffer) |
| WA target missed, cost-benefit not measured | greedy 1.141 times the model (target 1.10), measured before the erase-class free pool. The gap, largest first: 0.117 of WA in extra relocation, 0.046 in padding, 0.034 in checkpoint, summary and root units (`doc/verification.rst`, Write amplification). Every closed superblock stays in age class 0 over the 6.6 million cycles of the run, so cost-benefit picks the greedy victims; its run was not made |
| NS_CREATE commit over 50,000 cycles in `commit_busy` | 61,469 cycles, almost all of it waiting for the config record to become durable while the map/journal stream ahead of it makes nothing durable. The bank-sync wait is gone: paced commands now wait on `s_cmd` |
| `dr20_retire_cut` stalls | after a cut during a DIE_RETIRE drain and REPLAY, host traffic stalls for 300,000 cycles at the pool floors (FREE_SBS 2) while the restarted drain waits to finish |
| capacity rule does not see bad blocks | `bft_sbt` keeps no count of bad blocks or retired superblocks, so the limit is computed as if there were none, and grown bad blocks never raise spare-low or write-protect in the full design. Both work from the counts in the unit testbenches of `bft_cfg` and `bft_csr`; no top-level test of them exists |
| summary addresses are not kept (DR-24, DR-25) | the superblock table has no summary address, so a superblock whose summary failed, one on a retired die, and every superblock found by REPLAY are relocated with a scan of the map region, which at the default geometry reads 7.5 GB per victim |
| layout | `make pnr` lays out `bft_ddr_arb` alone, which passes. The other units and a reduced-size `bft_top` have not been laid out (about 30,000 cells route in an hour here, and the smallest other unit has 25,000), and the gate-level test and the reset-from-X check of a laid-out netlist are not built |
| CI on two cores not measured, and likely too long there | the run here used 227 CPU-minutes, most of it the top-level list on the coverage harness (156 CPU-minutes), so on two cores it would take about 115 minutes, too close to the 120-minute limit. The CI list needs to get cheaper: a faster coverage harness or shorter recovery tests |
| soak not complete | one seed of `make soak` reached 7 of its 50 power cuts, every recovery check and audit passing with no flushed write lost, before it was stopped for machine time; the three seeds take about an hour of CPU each and have not run to the end |
| default-geometry test | `default_geometry` runs a namespace of one extent, because a namespace of the whole user capacity fills 2^31 map entries before it commits (about 250 million cycles), and it reaches die 9, block 5, page 0 rather than the top of the table |
| coverage harness speed | the harness with coverage counters runs at about 2,400 cycles per CPU-second against about 6,000 without, mostly Verilator's out-of-line assertion-control calls and the line counters; the CI list costs about 150 CPU-minutes with them |
| command-order checker in the `bft_cmd_in` unit testbench | its FLUSH accounting (`a_flush_room`) fires on the unit testbench's duplicate-tag traffic, so it is bound in the top-level testbench and the formal proof only |
| map-cache pipeline model time | the model with the pass entry took 320 s with a load average of 30, over the five minutes that `make model` allows; it has not been run on a quiet machine |
| wear leveling while GC runs for space | `bft_gc` holds a wear-leveling victim back while it collects for space, so under continuous hot writes no move happens; `wl_static_skew` passes because its writes leave GC room, and a change that releases the victim at the GC floor was tried and hung the pool |
| map/journal reclaim rate | one reclaim frees one map/journal superblock per two rounds, so a stream that fills superblocks faster (many FLUSHes during long rounds) keeps more than `MJ_RECLAIM` closed until it slows down (`doc/unit_jrnl.rst`, Map/journal reclaim) |
| LOST entries in the reference model | the reference model has no LOST state, so `cov_gc_uncorrectable` parks a copy of each lost token outside the geometry until its LBA is rewritten |
| map-cache fill row check (model rule 21) is not reached in simulation | the unit testbench's DDR model returns one ID's reads in order, so a fill never lands while passes on its victim are stalled; the pipeline model checks the rule |
| mutant 5 waived | reset value that is never read; its bounded proof did not finish |
| config table compaction and unmap waits cost queue time | a create or grow that finds no room at the top of the packed extent table packs it first (about 4,096 cycles); an NS_RESIZE or NS_DELETE behind an unreleased shrink of its namespace waits at the head of the config queue |
