Verification
============

The top level of Bressay-FTL is verified by ``bressay_sim``, a C++ Verilator
testbench that drives ``bft_top`` only through its ports. Every outside device
is a C++ model written from the interface specification, the register map and
the NAND-resident formats, and every expected value comes from a
transaction-level reference model, never from the design. The testbench was
written without reading the RTL. Where the two disagree, the specification
decides, and the disagreement is listed under Findings below.

Testbench
---------

Each cycle the models drive the inputs of ``bft_top``, the model is evaluated
with the clock low, every handshake is sampled, and then the clock rises and
the models take the transfers of that edge. So no model depends
combinationally on an output of the block in the same cycle.

.. list-table::
   :header-rows: 1

   * - model
     - what it does
     - what it checks
   * - host front end
     - allocates tags and buffer handles, fills write buffers with fresh
       64-bit tokens, sends descriptors, applies QD and ``m_cpl``
       backpressure
     - every DONE, READ_UNIT and RELEASE record against the reference model;
       one record per READ unit with the last flag on the last one; HIT names
       an unreleased write buffer holding the expected token; exactly one
       RELEASE per acknowledged unit; no command accepted before REPLAY
   * - firmware
     - APB master and ``s_cfg`` source: geometry, user capacity, L2P base,
       pad handle, factory bad blocks, REPLAY, every config operation either
       waited for or queued without waiting, the config completion FIFO
       read by polling, debug window
     - config completion status against the predicted one (below),
       IO_ENABLE, register read-back
   * - channel controllers (8)
     - parse the ``m_nand`` beats, move data by reference between NAND, the
       buffer manager and DDR, return statuses with random ``s_nstat``
       backpressure
     - beat format and last flags, one operation per die except inside a
       SUSPEND window, where READs, and PROGRAMs to another block while an
       ERASE is suspended, run one at a time and each status is taken before
       the next operation or the RESUME; in-order programming within a
       block, no program or erase of a bad block, no erase of a superblock
       with programs in flight, no erase that takes the only copy of an
       LBA's latest data, program sources that hold data
   * - NAND
     - sparse pages per (die, plane, block) holding a host token or a 4 KiB
       image per unit; tR 2,000, tPROG 8,000, tBERS 20,000 cycles and a
       64-cycle transfer per unit, all settable; a page register per die,
       so a READ of the same block, page and plane as the die's last array
       operation, with no program or erase since, costs only the transfer;
       program, erase and uncorrectable-read faults by rate or by hook; a
       hook that holds one operation for extra cycles; suspend and resume,
       with PROGRAMs run inside a suspended erase; a program whose status
       the block has not taken becomes unreadable on a power cut, and an
       erase cut in flight leaves its block unreadable until erased again
     - every programmed unit counted by source: host handles, GC buffer
       handles, the pad handle, journal units and other DDR units
       (checkpoint pages, summaries, roots)
   * - DDR5 controller
     - AXI4 slave with settable read latency, random backpressure on every
       channel, byte strobes, up to 64 reads and 32 writes outstanding, read
       data of different IDs interleaved; memory never written holds noise
     - burst size and type, 4 KiB crossing, ``wlast``
   * - buffer manager
     - 4 KiB buffers by handle (host write buffers, read destinations, the
       pad handle)
     -

The reference model keeps, per namespace LBA, every version with the
acceptance number of the command that wrote it. A READ expects, per unit, the
latest version accepted before it (ZERO after a TRIM or if never written), as
the interface specification orders it. A FLUSH records its acceptance number,
and once it completes every LBA must be durable at that version or a later
one. Command status is predicted at acceptance from the namespace table the
firmware created (bad opcode, inactive namespace, LBA range, count, and
duplicate tags from the host's own view of the tags in flight).

Configuration epochs
~~~~~~~~~~~~~~~~~~~~

A commit happens somewhere between the acceptance of its operation on
``s_cfg`` and its completion, and the ports do not show the cycle. So from
acceptance to completion the model holds both configurations of the changed
namespace. A command of that namespace whose status differs between the two
may take either. The model applies it as if it succeeded and takes it back
(its versions removed) when the block answers with the other epoch's error.
For example, during a shrink of namespace 1 to 0x8000 a WRITE of LBA 0x9000
may complete OK (old epoch, and the unmap of the removed range then clears
it) or LBA_RANGE (new epoch). A create or grow widens the model at acceptance,
a shrink or delete narrows it at completion, and at that point the histories
past the new size are dropped, so a later grow or create must read ZERO
there. Config statuses are predicted as the interface specification gives
them: NS_CREATE BAD_ARG and NO_CAPACITY, NS_RESIZE NO_CAPACITY, STREAM_MAP
BAD_ARG past stream 15 or open superblock 3, BAD_OP for an unknown operation.
Where the specification gives no status (a resize or delete of an inactive
namespace, a GC_TUNE with low above high), any error is accepted and OK
fails.

Power-cut rule
~~~~~~~~~~~~~~

After a power cut and REPLAY every LBA the model knows must hold the version
current at the last completed FLUSH or any later accepted version. So a
flushed write reads back its token, an acknowledged write that was not
flushed reads its token or an older one of the same LBA (never older than
the flushed one), and no LBA shows another LBA's data. TRIMs are versions
too. A config operation that completed must have survived. One that was
accepted and not completed may come back either way, and a READ probe at the
namespace boundary tells which. For example, after an interrupted grow of
namespace 2 from 0x100000 to 0x180000 a READ of LBA 0x100000 completes OK for
the new size or LBA_RANGE for the old one. Every other namespace must still
be there. The value of each LBA is taken from the L2P in DDR after a
CLEAN_ALL, with the namespace extents learned from entries that point at
their own data, and through READs for extents with no mapped data left. What
came back then becomes the only, durable version of each LBA, and the audit
follows.

Checks at quiescent points
~~~~~~~~~~~~~~~~~~~~~~~~~~

The audit runs when no command is in flight and every write handle has been
released. If shrinks or deletes completed since the last format, it first
waits until UNMAPS_DONE has counted every one, because their unmap runs in
the background. It writes START to DBG_CLEAN and waits for DONE, so the DDR
copy of the L2P is whole, then reads the L2P straight from the DDR model and
every superblock entry through DBG_SBT. GC may still relocate while the host
is idle, so an attempt during which the NAND model saw any operation is
repeated, up to five times. It checks that

* every mapped entry points inside the data area to a NAND unit that holds its
  LBA's latest token, and no entry is BUFRES or LOST,
* every LBA with data is mapped,
* no unit is referenced by two entries,
* every superblock's valid count equals the entries that reference it,
* each namespace extent lies at one GMI extent (learned from the data).

Erases are checked as they happen in the NAND model (see the table above).

Durability check
~~~~~~~~~~~~~~~~

Between a format and the next power cut, durability is also checked after
every FLUSH by decoding the journal from the NAND model as the NAND-resident
formats define it. Every unit of the current power cycle whose first word is the
journal magic is parsed, the units are ordered by sequence number from 0, a
second copy of a sequence must carry the same records, and the contiguous
prefix is applied (map set and trim records) to an empty map. Every LBA must
then map to a unit holding its flushed token or a later one, or be unmapped
where the flushed or a later version is ZERO. Record numbers must run on
from unit to unit. After a power cut this check is off, and the power-cut
rule above holds durability instead.

A bound assertion that fails ends the test with a RESULT line that names the
cycle.

Reconfiguration and power-cut runs
----------------------------------

``--reconfig-every N`` runs mixed 70/30 single-unit traffic at QD 64 over
every active namespace, a tenth of it at the last 512 LBAs of a namespace (or
around the moving boundary while a resize is pending), with a FLUSH every 256
commands and 1% TRIMs. It posts a random config operation every N cycles once
the previous one has completed: NS_CREATE of a free namespace (2 to 7, 4,096
to 65,535 units), NS_RESIZE up or down (namespace 1 never below 0x2000),
NS_DELETE (not namespace 1), GC_TUNE with valid watermarks and either policy,
STREAM_MAP and CHECKPOINT. DIE_RETIRE is not sent. The user capacity is
0x800000, so the namespaces fit below the extents a root covers. Without
power cuts the run lasts ``--cycles`` (400,000). Every completed commit must
take at most 50,000 cycles from acceptance to completion, and none may answer
UNSUPPORTED.

``--powercuts N`` adds N power cuts, about ``--cut-every`` cycles (60,000)
apart. Each cut is one of four kinds, chosen at random: anywhere; during a
commit (an operation is posted and the cut falls within 30,000 cycles);
during a checkpoint round (CHECKPOINT is posted and the cut falls within
80,000 cycles); and while GC reads a victim (within 6,000 cycles of the first
GC read seen). After one cut in five the REPLAY that follows is cut too,
which counts as a cut of its own. A cut holds reset, drops every program
whose status the block has not taken, clears DDR and the buffer manager, and
abandons the commands in flight. Recovery follows the start-up of the
interface specification (registers, bad blocks, REPLAY), then the probes, the
power-cut rule and the audit. The run stops at the first failure. The
requirements' run is

.. code-block:: sh

   bressay_sim --workload mixed70 --reconfig-every 100000 --powercuts 50 --seed 3

Tests
-----

The list is ``dv/tests/cases/top.list``. Every test boots the block the way
the firmware does (reset, geometry, user capacity 0x20000, L2P base, pad
handle, bad blocks, REPLAY, NS_CREATE of namespace 1 with 0x18000 units on
the small geometry) unless it says otherwise, and ends with the audit. The
durability check runs after every FLUSH of every test. Most tests run the
NAND array at a quarter of its default times (``--fast-nand``: tR 500, tPROG
2,000, tBERS 5,000, a 16-cycle transfer) to keep the suite short. The tests
whose subject is timing (write_read, program_fail, group_timeout, suspend
and the measurements) keep the defaults.

.. list-table::
   :header-rows: 1
   :widths: 18 60

   * - test
     - what it does
   * - write_read
     - one 8-unit WRITE, READ while buffered, drain, READ again; all 8 units
       must come from NAND
   * - read_outcomes
     - GROUP_TIMEOUT at its maximum so a single unit stays buffered: READ
       gives HIT, an unwritten LBA gives ZERO, and after FLUSH the unit gives
       NAND
   * - overwrite_in_buffer
     - three overwrites of a 4-unit range and a 1-unit overwrite inside it,
       each followed by a READ that must be HIT with the newest handle, then
       FLUSH and read back
   * - hit_flip_race
     - 4-unit WRITEs marching through 1,024 LBAs, paced below the program
       bandwidth, with READs of the last 1,000 units written filling QD 48,
       so reads meet their flips; both HIT and NAND outcomes must occur
   * - row_updates
     - 64 back-to-back single-unit WRITEs to one map segment, then 1,500
       random single-unit commands on those 64 LBAs (the row
       read-modify-write case of the design review)
   * - trim_small
     - TRIMs of 4 and 1 units in written data, READs and rewrites around them
   * - trim_large
     - a 65,536-unit TRIM with READs accepted before it and READs and WRITEs
       racing it; reads after it must return ZERO or the newer data
   * - flush_durability
     - 400 random commands on 2,048 LBAs with 3% FLUSH; durability check
       after every FLUSH
   * - overlap
     - 800 overlapping WRITE, READ and TRIM commands of 1 to 16 units on a
       256-LBA window at QD 64
   * - backpressure
     - 1,500 random commands with 30% backpressure on ``m_cpl``, every AXI
       channel, ``m_nand`` and ``s_nstat``
   * - mixed70, sequential, overwrite_hot, trim_mix
     - the workloads of ``--workload`` (mixed 70/30 4 KiB, 128 KiB sequential
       writes then reads, a hot 64-LBA set on four streams, TRIM and FLUSH
       mixes)
   * - errors
     - opcodes 0, 9 and 15, three commands on an inactive namespace, three
       LBA range errors, READ and WRITE of more than 256 units; each gets its
       status, ERRORS counts them, CMD_ERROR is raised and the map is
       unchanged
   * - dup_tag
     - a 256-unit NAND READ with tag 77, then a WRITE with tag 77: DUP_TAG,
       the READ completes whole, DUP_TAGS is 1, the WRITE changed nothing
   * - cfg_ops
     - NS_CREATE errors (active, size zero, past capacity), REPLAY with I/O
       enabled, an unknown operation, STREAM_MAP of 16 streams and a bad
       target, a second namespace and writes on every stream
   * - cfg_urgent
     - GROUP_TIMEOUT at its maximum before REPLAY: REPLAY and NS_CREATE must
       still complete, NS_CREATE within the 50,000 cycles of a commit, and a
       FLUSH after a WRITE
   * - cfg_unsupported
     - NS_RESIZE, NS_DELETE, GC_TUNE and DIE_RETIRE complete OK or
       UNSUPPORTED
   * - checkpoint
     - CHECKPOINT completes OK, then its second completion and CKPT_DONE
   * - apb
     - reset value of every register, masks of RW registers, pslverr on
       unlisted addresses and bad geometry, read-only writes ignored, command
       and unit counters, COUNTER_CLEAR, RW1C interrupt status
   * - uncorrectable
     - an uncorrectable read of one unit gives one MEDIA record
   * - program_fail
     - PROGRAM_FAIL injected on a host program of page 1 or later while at
       least two other dies are busy, under random traffic
   * - bad_blocks
     - factory bad blocks loaded over BAD_LOAD (every plane of die 0 in
       superblock 1, and single planes elsewhere); 6,144 units written and
       read back
   * - journal_program_fail
     - PROGRAM_FAIL on the first journal unit, then writes and four FLUSHes,
       each with the durability check
   * - group_timeout
     - GROUP_TIMEOUT 2,000: a 3-unit WRITE with no FLUSH must be released
       within the timeout, a program and a margin, with PAD_UNITS rising
   * - suspend
     - READs of programmed data while 8-unit WRITEs keep the dies
       programming; SUSPEND must reach a running program and SUSPENDS must
       count it
   * - reset
     - a FLUSH presented and an APB read in the first cycle after reset;
       then traffic, reset at a random cycle with every model losing what a
       power cut loses, the same first-cycle accesses, REPLAY (format), and
       traffic again on NAND that still holds the old data
   * - fatal
     - an SLVERR on an L2P fill sets CONTROL.FATAL and its interrupt, a later
       command completes FATAL, and reset clears it
   * - pool_exhausted
     - 16 blocks per plane, every host stream open, random writes of twice
       the namespace with no FLUSH, ending with the audit (the design
       review's free-pool case)
   * - gc_race
     - 16 blocks per plane and 4 pages per block (15 data superblocks of
       512 units), namespace 4,096 units, GC_TUNE low 5, high 7, reserve 3,
       two fills of random writes; during the second, a WRITE or
       TRIM of an LBA is sent when GC's relocation READ of that LBA is seen,
       and when its relocation PROGRAM is seen (before the flip). All four
       combinations must occur, then the audit
   * - gc_program_fail
     - same pool, PROGRAM_FAIL on page 2 or later with at least two other
       dies busy; the superblock must be erased by priority GC, then the
       audit
   * - gc_checkpoint
     - same pool, six CHECKPOINT rounds posted while random writes with 2%
       FLUSH run and GC erases; durability after every FLUSH, audit
   * - gc_tune_traffic
     - same pool, six GC_TUNE operations (watermarks and policy changing)
       under writes; each commits OK within 50,000 cycles, audit
   * - dr01_pacing_stop
     - same pool, GROUP_TIMEOUT at its maximum, four streams open, two fills
       of random writes with no FLUSH; must finish (no 400,000-cycle stall)
       and pass the audit
   * - dr05_held_relocation
     - same pool, the first relocation PROGRAM held 300,000 cycles while the
       host overwrites everything live in its victim; the victim must not be
       erased while the relocation is held, and after reuse the audit holds
   * - dr17_reserve_streams
     - same pool, GC_TUNE reserve 3; writes until FREE_SBS is 4, then two
       256-unit WRITEs on streams mapped to open superblocks 0 and 1, no
       FLUSH; both complete and the audit holds
   * - dr18_fail_queued
     - same pool, a host PROGRAM of superblock X held 150,000 cycles on one
       die and a PROGRAM_FAIL on another die of X; X must not be erased while
       the held program is in flight (checked by the channel model), audit
   * - reconfig_traffic
     - ``--reconfig-every 12000`` for 240,000 cycles without CHECKPOINT:
       every operation in turn with traffic at the namespace edges, so
       commands straddle each commit; every commit within 50,000 cycles
   * - shrink_inflight
     - shrink of namespace 1 from 0x18000 to 0x8000 with 300 READs and
       WRITEs of [0x7F00, 0x17F00) queued behind it, then a grow back; the
       regrown range reads ZERO
   * - delete_inflight
     - NS_DELETE of a written namespace with READs and TRIMs of it in flight;
       later commands get NS_INACTIVE, and a new namespace of the same number
       reads ZERO
   * - cfg_back_to_back
     - six operations queued without waiting (STREAM_MAP, two NS_CREATE,
       GC_TUNE, NS_RESIZE, STREAM_MAP) under writes; all complete OK and
       the epoch moves at least four times
   * - cfg_backpressure
     - 24 STREAM_MAP operations with the completion FIFO unread for 150,000
       cycles: CFGC_STATUS stays at most 16 and ``s_cfg`` holds the rest; all
       complete once the FIFO is read
   * - cfg_errors
     - every config status: BAD_OP (operations 0, 9, 255), BAD_ARG (create of
       an active namespace, size zero, STREAM_MAP stream 16 or superblock 4),
       NO_CAPACITY (create and grow), BAD_STATE (REPLAY with I/O enabled),
       UNSUPPORTED (DIE_RETIRE), an error for resize and delete of an
       inactive namespace and for bad GC_TUNE values; the epoch never moves
   * - commit_busy
     - default NAND times, the small pool above filled once, GC_TUNE low 10,
       high 12, reserve 3 so GC, erases and pacing are active, QD 128 with
       70% READs of programmed data; NS_CREATE, a shrink and a grow of
       namespace 1, GC_TUNE and NS_DELETE each commit within 50,000 cycles
   * - epoch_record_order
     - a grow of namespace 2 into a second extent with WRITEs of the new
       range sent from the cycle it is accepted, then FLUSH; in the journal no
       map-set record of the new extent comes before the CONFIG record
   * - dr12_resize_cut
     - cut within 30,500 cycles of accepting a grow of namespace 2 into a new
       extent, with new-epoch WRITEs and FLUSHes in flight; after REPLAY,
       NS_CREATE of namespace 3 reads ZERO
   * - replay_cut
     - writes and FLUSHes, cut, REPLAY, more writes, cut, and a cut inside
       the REPLAY that follows
   * - dr16_second_cut
     - two cuts right after the format and NS_CREATE, then writes, FLUSH, cut,
       REPLAY, writes, FLUSH and a second cut with CKPT_LENGTH at its maximum
       (no round in between)
   * - dr06_journal_fail_cut
     - PROGRAM_FAIL on the first journal unit, four rounds of writes and
       FLUSH, cut, REPLAY
   * - dr14_root_fail
     - two pages per block so root blocks fill quickly, PROGRAM_FAIL on the
       first root page, up to eight CHECKPOINT rounds until a root block is
       erased, a cut during that erase (or after the last round)
   * - dr13_open_cut
     - cut within 3,000 cycles of the third superblock's first PROGRAM, then
       20,000 random writes: no PROGRAM may hit a written page
   * - dr02_ckpt_copy
     - WRITE and FLUSH of one LBA, overwrite held in the buffer
       (GROUP_TIMEOUT at its maximum), CHECKPOINT to its root, cut: the
       flushed token must come back
   * - dr21_shrink_grow
     - shrink of namespace 2 inside its extent and grow back, reading ZERO;
       then again with a cut after the shrink completes
   * - powercut_rand_1, powercut_rand_2
     - ``--reconfig-every 30000`` with three power cuts 40,000 cycles apart,
       seeds 3 and 5
   * - measure_hit_latency
     - the hit-to-dispatch figure below, failing past 24 cycles

Cover points
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - cover point
     - where
   * - READ outcomes NAND, HIT, ZERO and MEDIA
     - read_outcomes, hit_flip_race, uncorrectable
   * - overwrite of a buffered unit, with HIT on the newest handle
     - overwrite_in_buffer, overwrite_hot
   * - TRIM of 1 to 65,536 units, with reads and writes before and after
     - trim_small, trim_large, trim_mix
   * - every DONE status (OK, BAD_OPCODE, NS_INACTIVE, LBA_RANGE, BAD_COUNT,
       DUP_TAG, FATAL)
     - errors, dup_tag, fatal
   * - config statuses OK, BAD_OP, BAD_ARG, NO_CAPACITY, BAD_STATE,
       UNSUPPORTED
     - cfg_ops, cfg_unsupported
   * - PROGRAM_FAIL on host data and on a journal unit
     - program_fail, journal_program_fail
   * - padded partial group (FLUSH and timeout)
     - read_outcomes, group_timeout
   * - SUSPEND with reads, and RESUME
     - suspend
   * - backpressure on every port
     - backpressure
   * - reset in mid-traffic and access in the first cycle after it
     - reset
   * - factory bad blocks, including a die with no good plane
     - bad_blocks

How to run
----------

.. code-block:: sh

   make sim            # build build/sim/bressay_sim from rtl/bft.f and dv/sva
   make test-top       # every test of dv/tests/cases/top.list
   make measure        # every measurement below (union of the measure-* targets)
   make sim-selftest   # the device models and the journal decoder alone
   build/sim/bressay_sim --list
   build/sim/bressay_sim --test reset --seed 21 --trace   # needs SIM_TRACE=1
   build/sim/bressay_sim --geom small --workload randwrite --fills 2 --seed 11 --report wa
   build/sim/bressay_sim --workload mixed70 --reconfig-every 100000 --powercuts 50 --seed 3

``test-top`` prints ``RESULT top/<name> PASS`` or ``RESULT top/<name> FAIL
<reason>`` per test and the totals, and keeps each log in
``build/sim/logs``. A failing test listed in
``dv/tests/cases/top_known.list`` (and, for ``make test``,
``dv/tests/known_failures.txt``) does not fail the target. Every run has a
cycle watchdog (``--max-cycles``, 1,500,000 by default) that fails the test
with a report of what is still in flight.

Each measurement target runs one harness command, keeps its log in
``build/sim/logs/<target>.log`` and fails when the run exits non-zero (a
crash, an error, or a figure past its target, which the run turns into
``RESULT ... FAIL``) or prints no ``MEASURE`` or ``REPORT`` line.

.. list-table::
   :header-rows: 1
   :widths: 22 60

   * - target
     - run
   * - measure-latency
     - READ of a unit on NAND after a map-cache hit, on an idle die, 15 times;
       fails past 24 cycles
   * - measure-read
     - 6,000 single-unit READs at QD 256, 90% in 512 hot segments, 220-cycle
       DDR, of LBAs never written (no NAND involved), cycles per command over
       the last five sixths; fails past 4. Also sequential READs in one
       granule
   * - measure-write
     - the same with 2,500 single-unit WRITEs to offsets 32 to 63 of the
       segments, with NAND times short enough that programs are not the
       limit (tR 100, tPROG 200, tBERS 500, a 2-cycle transfer). At the
       default times the write buffer does not absorb the run and it is
       program-bound (39 cycles per WRITE)
   * - measure-mixed
     - 6,000 commands, 70% READs of never-written offsets 0 to 31 and 30%
       WRITEs of offsets 32 to 63 of the same segments, with the same short
       NAND times
   * - measure-gc-throughput
     - 15 data superblocks, GC active, 6,000 commands (10% WRITEs, 90%
       single-unit TRIMs) while GC relocates; cycles per command, AXI read
       beats per cycle and DDR reads outstanding (the design review's map
       cache case with GC)
   * - measure-wa-greedy, measure-wa-cb
     - ``--geom small --workload randwrite --fills 2 --seed 11 --report wa``
       with GC_TUNE low 6, high 8, reserve 4 and the policy named, NAND at
       tR 100, tPROG 400, tBERS 1,000 and a 4-cycle transfer (the times do not
       change which units are programmed, only how long the run takes). The
       GC model gets the same writes, geometry, bad blocks, reserve 4 and
       policy. The figure is the WA over the second fill, every programmed
       unit counted (host data, relocations, padding, journal, checkpoint,
       summary and root units); fails past 1.10 times the model's over the
       same writes
   * - measure-reconfig
     - 400,000 cycles of the mixed traffic of ``--reconfig-every`` without
       reconfiguration, then the same traffic with an operation every 25,000
       cycles (no CHECKPOINT). The p99.9 latency of commands accepted while
       an operation was between acceptance and completion is compared with
       the p99.9 of the first run; fails on a rise past 4,096 cycles, a commit
       past 50,000 cycles or an UNSUPPORTED answer
   * - measure-flush, measure-journal
     - FLUSH latency and journal overhead, no target

``make measure`` takes far longer than the test list (the WA runs write
405,504 units each), so it runs outside ``make test``. Only
measure_hit_latency is also in the test list.

Measured results
----------------

The figures below were printed by the make target named in each row, on the
small geometry with no backpressure, on the working tree of the last run
(GC, the REPLAY rebuild and the remaining config operations under
construction). The FLUSH and journal rows are from the previous RTL and were
not run again.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 14

   * - figure
     - measured
     - target
     - make target
   * - cycles from ``s_cmd`` acceptance to the ``m_nand`` READ header, map-cache
       hit on an idle die (worst and median of 15)
     - 20 and 20
     - at most 24
     - measure-latency
   * - cycles per translated READ command, 90% of LBAs in 512 hot segments,
       220-cycle DDR, QD 256 (hit ratio 89.3%)
     - 1.15
     - at most 4
     - measure-read
   * - cycles per command, sequential 4 KiB READs in one granule at QD 64
     - 1.00
     - at most 4
     - measure-read
   * - cycles per translated WRITE command, 90% hits (94.7%), 220-cycle
       DDR, short NAND times
     - 2.32
     - at most 4
     - measure-write
   * - the same at the default NAND times (program-bound, for reference)
     - 39.0
     - none
     - measure-write, default times
   * - cycles per translated command, mixed 70/30, 90% hits (91.6%),
       220-cycle DDR, short NAND times
     - 1.44
     - at most 4
     - measure-mixed
   * - FLUSH latency after 64 random 4 KiB WRITEs (median and worst of 6)
     - 18,403 and 18,502 cycles
     - none
     - measure-flush
   * - journal bytes per host unit, random 4 KiB WRITEs with a FLUSH every 256
       commands; NAND units programmed per host unit, no GC
     - 21.3; 1.16
     - none
     - measure-journal
   * - WA of the C++ GC model, ``--workload randwrite --fills 2 --seed 11``,
       namespace 202,752 units (7.68 of 9.9 of raw), reserve 4, greedy (whole
       run, and over the second fill)
     - 1.211 and 1.422
     - reference for the WA target
     - measure-wa-greedy (model line)
   * - WA of the block, greedy and cost-benefit
     - not run: host writes still stall once the pool reaches its floors
     - at most 1.10 times the model's
     - measure-wa-greedy, measure-wa-cb
   * - translated commands and AXI read beats per cycle with GC active
     - not run, same reason
     - at most 4
     - measure-gc-throughput
   * - p99.9 latency rise during commits, longest commit
     - p99.9 of the 1,138 commands accepted during commits 36,237 cycles,
       against 98,756 for the 2,587 commands of the same run without
       reconfiguration (no rise); longest commit 29,378 cycles
     - 4,096 and 50,000 cycles
     - measure-reconfig
   * - top-level tests (31 earlier, 26 new)
     - 43 of 57 pass; the 14 in ``dv/tests/cases/top_known.list`` fail for
       the reasons given there (GC at the pool floors, one count fault,
       REPLAY cases)
     - all
     - test-top
   * - model self-test (devices, reference model with epochs and rebase, GC
       model, journal decoder)
     - 5 of 5 pass
     - all
     - sim-selftest

The tests were run three or four at a time on a machine shared with other
builds (1,500 to 4,500 simulated cycles a second). A failing test now ends at
its first error, so most of the new tests end within one or two minutes of
CPU; once their features work, the GC tests run about 10,000 host writes
each and the power-cut tests one to three recoveries each.

Planned tests
-------------

DIE_RETIRE is not being built, so its cases have no test yet. Each follows a
design-review case whose rule the specification already carries.

.. list-table::
   :header-rows: 1

   * - review case
     - planned test
     - expected outcome
   * - DR-19
     - DIE_RETIRE moves the next journal position off the retired die, FLUSH,
       power cut, REPLAY
     - the walk skips the erased position, reads the config record and every
       flushed write
   * - DR-20
     - checkpoint a cold range whose map pages land on die 37, DIE_RETIRE
       die=37, power cycle with the die unreadable
     - REPLAY reads every map page and root from other dies and loses nothing
   * - requirements corner case
     - DIE_RETIRE of a die that holds the current GC victim
     - the victim is drained twice over, the second copy's CAS fails, and
       the erase skips the retired die

Findings
--------

Each row is a case where the block and the specification disagree, on the
working tree of the last run (RTL under construction by the designers while
these tests were written). The RTL was not changed by verification. Three
earlier faults found by these tests are fixed and no longer listed: the write
path stalling when the host stream opened its second superblock, a PROGRAM
whose plane mask skips a bad plane carrying that plane's unfilled group slots
as data (bad_blocks), and journal TRIM records covering from the row start to
entry 63 (seen by the durability check in backpressure, overlap, trim_mix and
reset).

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - test
     - stimulus
     - expected
     - seen
   * - gc_checkpoint, dr18_fail_queued
     - 4 pages per block, GC_TUNE low 5 high 7 reserve 3, random
       single-unit writes with CHECKPOINT rounds or a PROGRAM_FAIL
     - GC keeps the pool above the host floor and every write completes
     - host writes stall at FREE_SBS 3 (the reserve) while GC goes on
       relocating (gc_checkpoint: 21 victims, 6,575 units relocated for
       2,900 host units)
   * - powercut_rand_1, powercut_rand_2
     - random commits under mixed traffic, before any cut (a few thousand
       cycles after a STREAM_MAP)
     - no bound assertion fails
     - ``a_old_bank_window`` in the config checker: a command is translated
       with the old bank more than two cycles after a flip
   * - gc_program_fail
     - 15 data superblocks of 512 units, GC active, a PROGRAM_FAIL, random
       writes with 1% FLUSH and no checkpoint round
     - every journal unit since the last root stays on NAND
     - journal units 0 to 24 are erased between two FLUSHes, so the flushed
       state is no longer reachable by a replay
   * - gc_race, gc_tune_traffic, dr05_held_relocation, dr17_reserve_streams
     - 4 pages per block (512-unit superblocks), single-unit writes on one
       stream
     - writes go on (FREE_SBS 12, above GC_TUNE low)
     - every run stalls after 1,044 units, about two superblocks of the
       stream
   * - reset, fatal
     - power cut in mid-traffic, then REPLAY
     - REPLAY completes (rebuild or format)
     - no completion within 400,000 cycles on the working tree (the
       committed RTL formats and passes)
   * - pool_exhausted, dr01_pacing_stop
     - free pool at its floors with every stream open, no FLUSH
     - every write completes and the audit holds
     - host writes stall (24,260 of 32,768 and 4,131 units) with the pool
       below its floors, two victims taken and never erased, and NAND and
       DDR idle
   * - replay_cut, dr02_ckpt_copy, dr06_journal_fail_cut, dr12_resize_cut,
       dr13_open_cut, dr14_root_fail, dr16_second_cut, dr21_shrink_grow,
       ``--powercuts``
     - power cut, then REPLAY
     - the configuration and every flushed write come back
     - on the committed RTL REPLAY formats the drive (the rebuild is not
       built); on the working tree it does not complete within 400,000
       cycles
