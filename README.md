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
  skipping, padding of host groups on FLUSH and on a timeout and of GC groups
  once no relocation is on its way, P2L logging and program-failure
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
  positions, written from one of two P2L areas per stream. The summary
  address is kept in the superblock table, carried by the close record and
  stored in the table snapshot. A summary whose program fails is written
  again on the map/journal stream before its superblock closes, a die drain
  copies every summary with a unit on the die, a map/journal superblock is
  released only after the summaries it holds are copied, and REPLAY rebuilds
  the P2L of up to 16 superblocks open at the cut and writes it as their
  summaries. GC reads every summary from its address and falls back to the
  map scan only for an unreadable summary or one that missed live units
  (SUMMARY_SCANS); SUMMARY_WRITES counts the summaries written again.
- Grown bad blocks survive a power cycle once their BAD_BLOCK record is
  durable: the bad maps are part of the SBT snapshot and REPLAY applies the
  BAD_BLOCK records of the journal walk. A block whose record was not yet
  durable at the cut is used again after REPLAY and marked again if it fails.
- Die scheduler with 64 queues of 16 entries, reads ahead of programs,
  suspend and resume limits, a starvation bound, urgent journal groups on a
  program port of their own, so a config record never waits behind host
  program groups, and a host/GC share. Every block with a PROGRAM_FAIL stays
  fenced on its die until it is erased: a queued group program for it goes
  out without the failed planes, or not at all.
- Journal of 64-bit records in 4 KiB units with a durable prefix, FLUSH and
  config durability, reissue after a journal program failure, incremental
  checkpoint rounds with a directory, SBT and config snapshots and alternating
  root candidates, reclaim of the oldest closed map/journal superblock once
  two rounds have rewritten its live pages, and a REPLAY that rebuilds the
  map, the superblock table and the configuration from the newest root and
  the journal after a cut, or formats a drive without a valid root. When the
  stream enters a map/journal superblock that no durable NEXT_MAP_SB names
  (one whose predecessor lost every block before its middle, say), FLUSH and
  the other waits on durability are held until a checkpoint round started at
  once has written a root that the replay walk reaches it from.
- NS_CREATE, NS_RESIZE, NS_DELETE, GC_TUNE, DIE_RETIRE and STREAM_MAP commit
  at epoch boundaries with a config record in the journal and wait for no
  command. A shrink or a delete is unmapped in the background through the trim engine,
  after every older command, and its extents are freed once that unmap is
  durable. CHECKPOINT reports its start and its root.
- A capacity rule: the block computes the largest user capacity that lets GC
  always make progress (held superblocks and a spare that guarantees the GC
  gain), refuses NS_CREATE, a grow, GC_TUNE and DIE_RETIRE past it with
  NO_CAPACITY, and holds host commands off while a USER_CAPACITY written
  past it stands. Grown bad blocks and retired superblocks, counted by the
  superblock table, lower the limit while the drive runs: the block then
  raises spare-low, and write-protects WRITEs and TRIMs at a floor below the
  limit while READs, FLUSH and CHECKPOINT go on.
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
`N passed, M failed` line. The top-level tests of `dv/tests/cases/top.list`
run on a harness that counts line, branch and cover-point coverage, so
`make coverage` afterwards only merges and reports what they left. That list
is a small set of tests, picked from per-test coverage files, that hits every
cover point. Every other test of the CI list (`dv/tests/cases/top_fast.list`)
runs on a second harness without the counters, which takes about half the
CPU time. `.ci/run` installs what is missing and runs four timed stages: the
test command, `make coverage`, `make formal` (five SymbiYosys proofs, side by
side) and `make mutants mutants-eqv`.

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
row. A row marked "earlier RTL" was measured on an earlier tree and was not
run again.

| figure | measured | target | make target |
| --- | --- | --- | --- |
| map-cache hit to m_nand READ header, idle die | 23 cycles | at most 24 | `make measure-latency` |
| translated READ commands, 90% hits, 220-cycle DDR | 1.29 cycles each (earlier RTL) | at most 4 | `make measure-read` |
| translated WRITE commands, 90% hits, 220-cycle DDR, tPROG 200 | 2.89 cycles each (earlier RTL) | at most 4 | `make measure-write` |
| translated mixed 70/30 commands, same conditions | 1.65 cycles each (earlier RTL) | at most 4 | `make measure-mixed` |
| sequential 4 KiB READs in one granule, QD 64 | 1.00 cycle each (earlier RTL) | at most 4 | `make measure-read` |
| map cache at 90% hits, 220-cycle DDR: mixed, reads, UPDATE and CAS | 0.728, 0.720 and 0.690 operations a cycle | at least 0.25 and 0.5 | `make unit-mapc` |
| victim selection | 7 to 18 cycles (victim_greedy), 16 to 25 while the index moves (victim_moving) | bounded (80) | `make unit-sbt` |
| capacity limit, small geometry, reset and tightest GC_TUNE | 198,016 and 211,344 units | rule of `doc/interface.rst` | `make unit-cfg` |
| capacity limit, default geometry, same | 2,209,536,000 and 2,225,002,752 units | same | `make unit-cfg` |
| NS_CREATE commit, small pool at its limit, QD 128 mixed traffic | 38,678 cycles | at most 50,000 | `make test` (commit_busy) |
| capacity limit and floor, small pool at the tightest GC_TUNE, five grown bad blocks | limit 1,428 to 1,348 and floor 1,500 to 1,420 units, 16 a block, spare-low from the first and write-protect from the fifth, as the rule gives | rule of `doc/interface.rst` | `make test` (spare_write_protect, before and after its power cycle) |
| map scans of GC after an unreadable summary | 1, for that superblock only | 1 | `make test` (summary_uncorrectable) |
| map scans of GC after a cut, 14 superblocks collected | 0: REPLAY rebuilds the summaries of the 3 superblocks open at the cut (SUMMARY_WRITES 3), and the 11 closed ones are read from their restored summary addresses | 0 | `make test` (dr25_open_cut_summary) |
| GC model WA, randwrite, 2 fills, seed 11, greedy and cost-benefit, over the second fill | 1.4217 and 1.4220 | reference | `make measure-wa-greedy`, `make measure-wa-cb` |
| block WA, greedy, same run | 1.5869, 1.116 x model (missed) | at most 1.10 x model | `make measure-wa-greedy` |
| block WA, cost-benefit, same run | 1.5973, 1.123 x model (missed) | at most 1.10 x model | `make measure-wa-cb` |
| p99.9 latency rise during a commit, longest commit, mixed 70/30 | no rise, longest commit 29,378 cycles (earlier RTL) | at most 4,096 and 50,000 cycles | `make measure-reconfig` |
| line and branch coverage of the 26 tests of `top.list` on the coverage harness | 93.8% (lines 99.9%, branches 92.8%), 169 of 176 cover points hit, 7 excluded with reasons | 90%, every point hit or excluded | `make coverage` |
| layout of `bft_ddr_arb` (4,857 cells, 413 um2) | every net routed, no DRC violation, setup/hold slack +22.9/+0.0 ps at WC and +194.1/+0.0 ps at BC, the hold figure on a feed-through from an input port to an output port | all met | `make pnr` |
| layout of `bft_csr` (28,546 cells, 3,859 um2) | every net routed, no DRC violation, setup/hold slack +147.0/+41.9 ps at WC and +254.1/+42.2 ps at BC | all met | `make pnr PNR_DESIGNS=bft_csr:40 PNR_JOBS=3` |
| power-cut soak, mixed 70/30 with reconfiguration every 100,000 cycles, seeds 4 and 5 | pass: 50 power cuts each (16 and 17 inside REPLAY) over 24.2 and 28.1 million cycles, every recovery check held and every audit clean. Seed 3 of `make soak` was not run on this tree for time | 50 cuts, no flushed write lost | `make soak SOAK_SEEDS="4 5"` |
| gate-level write_read, routed `bft_ddr_arb` and `bft_csr` netlists, each in the top level | pass, 191,104 cycles each, audit clean | pass | `make gate GATE_DESIGNS="bft_ddr_arb bft_csr"` |
| reset from X in Icarus, routed `bft_ddr_arb` and `bft_csr` netlists | 38 and 9 control outputs known in every cycle after reset | every control output known | `make reset-x GATE_DESIGNS="bft_ddr_arb bft_csr"` |
| synthesis of the whole design at 575 MHz, slow corner, before placement | 1,342,337 cells, 790 macros, 510,748 um2, worst slack +40.4 ps, no failing endpoint. 6 minutes on two parallel runs with cached netlists of the unchanged units, about 52 minutes on two cores without | slack 0 | `make synth` |

`doc/synthesis.rst` gives the unit figures of this tree. The five formal
proofs (`make formal`) pass: the relocation compare-and-swap, bounded at depth
8; the epoch commit of `bft_cfg` by k-induction; the command order and FLUSH
rule of `bft_cmd_in`, bounded at depth 10; ownership of the write-buffer free
list and of the free superblock pool by k-induction; and the victim answer
bound, bounded at depth 24 (`doc/formal.rst`).

Test status: every unit testbench passes, and `dv/tests/known_failures.txt`
is empty. The CI list holds 122 top-level tests (`dv/tests/cases/top.list`
and `top_fast.list`), and `dv/tests/cases/top_known.list` is empty. The 11
tests of `make test-long` (`dv/tests/cases/top_long.list`) are outside CI
for their length. The table gives, for each, what the CI list exercises of
the same feature. The CI figures of this tree are in `doc/verification.rst`,
Continuous integration.

| test of `make test-long` | the same feature in CI |
| --- | --- |
| powercut_rand_2 | powercut_rand_1 runs the same test on another seed |
| dr25_cut_in_replay | replay_cut cuts power inside REPLAY, and dr25_open_cut_summary and dr25_double_cut check the summaries that REPLAY writes for superblocks open at a cut. Only this test cuts power while those summaries are being written |
| summary_set_record | summary_fail_cut, summary_reclaim and dr25_double_cut write SUMMARY_SET records and check that GC then scans no superblock. Only this test checks every record on NAND against the formats and the reference model |
| p2l_open_cut | dr25_open_cut_summary runs the same P2L rebuild after a cut and checks that GC scans no superblock. Only this test compares each rebuilt P2L area with the NAND and reference models |
| dr20_retire_root | dr20_retire_io retires a die under traffic and makes it unreadable across a power cycle. Only this test retires the die that holds root candidates |
| mj_reclaim_cut | mj_reclaim_rounds runs the reclaim rounds without a cut. No CI test cuts power during a reclaim round |
| dr19_retire_walk_cut | mj_retire_open retires a die of the open map/journal superblock, with FLUSHes, and cuts power after the drain, and dr20_retire_cut cuts power during a drain. Only this test cuts power before the drain ends with the next journal position on the retired die, so that REPLAY walks past it |
| wl_hot_fills | wl_static_skew checks the spread bound at every pass, with one hot range in bursts rather than whole fills |
| limit_mix (seed 13, 12,000 operations) | limit_mix runs the same checks on seed 6 with fewer operations |
| limit_retire (seed 14, 8,000 operations) | limit_retire runs the same checks on seed 1 with fewer operations |
| gcpad_levels (seed 0, GC_BUF_COUNT 32, GROUP_TIMEOUT 1) | gcpad_bufs runs the same traffic at GROUP_TIMEOUT 4 |

## Known issues

| item | reason |
| --- | --- |
| timing after placement | `make synth` meets 575 MHz on the whole design before placement, with no design repair. One unit alone misses on an input-to-output path that the whole design starts at flops, where it meets the clock: `bft_alloc` -69.9 ps (`retired_mask` to `open_clear`). Only `bft_ddr_arb` and `bft_csr` are laid out, so setup after placement and hold are checked for those two only |
| FLUSH after a map/journal superblock that no NEXT_MAP_SB names | when the stream enters such a superblock (its predecessor lost every block before its middle, its successor could not be taken, or the record's unit landed in it), FLUSH, config completions and GC erases wait for the checkpoint round that the block starts at once: about 41,000 cycles in `mjlost_journal`, most of it the round's snapshot reads with every die idle. On a geometry whose superblock holds fewer units than the stream has in flight this can cost a round per superblock, and while no root candidate can take a root such a FLUSH does not complete until REPLAY |
| WA target missed | greedy 1.5869, 1.116 times the model, and cost-benefit 1.5973, 1.123 times (target 1.10), after two attempts (`make measure-wa-greedy`, `make measure-wa-cb`). Greedy is also above the 1.113 that an earlier tree gave on the same run. Seeds 12 and 13 of the same run gave 1.115 (greedy) and seed 12 1.126 (cost-benefit), and one seed moves by about 0.01 with any change in the block's timing. Of the 0.165 of WA between greedy and the model, most is extra relocation from superblocks held out of the data pool (map/journal superblocks, a victim in its scan, the parked successor), then map/journal padding, checkpoint pages, summaries and host padding (`doc/verification.rst`, Write amplification). The closing audit of both runs found GC still relocating after six attempts, because GC goes on until the pool is above high once the host stops. The figure is over the second fill, while the drive is still filling; a third fill has not been run |
| REPLAY rebuilds at most 16 summaries | the P2L rebuild uses the 16 P2L areas, so a REPLAY that finds more than 16 data superblocks open at the cut, or closed without a summary, leaves the rest without one and GC relocates each of them by a map scan (SUMMARY_SCANS). Seven streams are open at most, so only a cut that also lost many close records meets this, and no test reaches it |
| a summary copy with an unreadable unit | a summary that a drain or a reclaim copies from NAND and that has an unreadable unit is left where it was. Once its map/journal superblock is released, or its die is gone, GC finds the summary wrong and relocates that superblock by a map scan |
| layout | `make pnr` lays out `bft_ddr_arb` (20 minutes on two threads) and `bft_csr` (47 minutes on three), both pass at both corners with the port hold constraints of `syn/constraint.sdc`, and `make gate` and `make reset-x` pass on their routed netlists. The other units and a reduced-size `bft_top` have not been laid out: they hold 25,000 to 226,000 cells each in synthesis |
| CI time | `taskset -c 0,1 ./.ci/run` (clean clone, empty `HOME`) of the RTL of this tree passed every stage in 85.6 minutes and 165 CPU-minutes on two cores, under the 120-minute limit but above the 110 CPU-minutes that CI aims at (`doc/verification.rst`, Continuous integration) |
| priority victims still open | a superblock queued for priority GC while it is still OPEN (the host's open superblock after a failure, with the host stopped) gets a priority-only victim request every 1,024 cycles that the victim index answers with none until it closes. It costs a few cycles each time and no NAND work. A data context whose superblock lost its last good block also waits for the group being built to fill or to reach GROUP_TIMEOUT before it closes |
| GC streams padded at DIE_RETIRE | the commit of a DIE_RETIRE still pads the open GC streams to their close while relocations are on their way to them (about 450 padding units in `limit_retire`). It costs space and program time, not progress, because the admission bound and the drain pacing hold the pool |
| default-geometry test | `default_geometry` runs a namespace of one extent, because a namespace of the whole user capacity fills 2^31 map entries before it commits (about 250 million cycles), and it reaches die 9, block 5, page 0 rather than the top of the table |
| REPLAY time in the tests | after a cut REPLAY fills every map page of every extent in use at one DDR beat a cycle (131,072 beats an extent) and then rebuilds the counts and runs its closing round, about 245,000 to 330,000 cycles for one namespace on the small geometry, which is most of the cycles of the recovery tests. A smaller namespace saves nothing, since the fill covers whole extents. The harness runs about 5,000 cycles a CPU second without coverage counters, so each power cut in a test costs about a CPU minute. A profile of the harness spreads its time over the whole model, with the 64 die queues of the scheduler the largest part (about 30%), so no single change to the harness makes it much faster |
| map-cache pipeline model time | the model with the pass entry took 320 s with a load average of 30, over the five minutes that `make model` allows; it has not been run on a quiet machine |
| wear leveling while GC runs for space | `bft_gc` holds a wear-leveling victim back while it collects for space, so under continuous hot writes no move happens. `wl_static_skew` and `wl_hot_fills` pass because the host rests after each burst until GC is idle, so no test covers wear leveling under writes that keep GC busy all the time, and a change that releases the victim at the GC floor was tried and hung the pool |
| map/journal reclaim rate | one reclaim frees one map/journal superblock per two rounds, so a stream that fills superblocks faster (many FLUSHes during long rounds) keeps more than `MJ_RECLAIM` closed until it slows down (`doc/unit_jrnl.rst`, Map/journal reclaim) |
| LOST entries in the reference model | the reference model has no LOST state, so `cov_gc_uncorrectable` parks a copy of each lost token outside the geometry until its LBA is rewritten |
| map-cache fill row check (model rule 21) is not reached in simulation | the unit testbench's DDR model returns one ID's reads in order, so a fill never lands while passes on its victim are stalled; the pipeline model checks the rule |
| mutant 5 waived | reset value that is never read; its bounded proof did not finish |
| config table compaction and unmap waits cost queue time | a create or grow that finds no room at the top of the packed extent table packs it first (about 4,096 cycles); an NS_RESIZE or NS_DELETE behind an unreleased shrink of its namespace waits at the head of the config queue |
