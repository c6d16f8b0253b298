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
every superblock entry through DBG_SBT, once before and once after the L2P,
because a relocation group that flips between the two reads moves 16 counts
from one superblock to another. GC may still relocate while the host is
idle, so an attempt during which the NAND model saw any operation or a count
changed is repeated, up to five times. If the last attempt still sees work,
the audit fails and says so ahead of its findings. It checks that

* no map entry points to a die whose DIE_RETIRE drain has completed,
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
     - NS_RESIZE, NS_DELETE and GC_TUNE complete OK or UNSUPPORTED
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
       an error for resize and delete of an inactive namespace and for bad
       GC_TUNE values; the epoch never moves (DIE_RETIRE statuses are in
       wl_retire_errors)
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
   * - wl_static_skew
     - the small pool with two pages per block (superblocks of 256 units),
       namespace 1 of 0x600 units, the first 0x300 LBAs written once and
       24,000 single-unit writes over the rest, WL_CTRL threshold 4 and
       WL_RATE 20,000. Every 512 writes the erase counts
       of the NAND model's own blocks (per superblock the highest over its
       good blocks, leaving out superblock 0 and superblocks that hold
       map/journal units) must span at most 8, the threshold plus a margin
       of 4. The hottest superblock must reach 10 erases, so that a run
       without wear leveling would fail, and WL_MOVES must rise
   * - wl_grown_bad
     - the small pool with GC, 70% writes, up to six PROGRAM_FAIL and four
       ERASE_FAIL on random blocks (never block 0, at most one per
       superblock), an audit after each of six phases and a READ of every
       LBA at the end. GROWN_BAD rises by the number of distinct blocks
       that failed, and PROGRAM_FAILS and ERASE_FAILS by the failures
   * - wl_retire_errors
     - DIE_RETIRE before REPLAY (BAD_STATE), of die 8 and 63 (BAD_ARG), with
       the user capacity above what seven dies hold (NO_CAPACITY), then with
       room for one retire: die 6 (OK), die 7 posted behind it (BUSY) and
       die 6 again (BAD_STATE). The epoch and the RETIRED mask move only for
       die 6
   * - dr20_retire_io
     - the small pool filled once, a CHECKPOINT round, DIE_RETIRE of die 5
       under mixed traffic with GC. After the completion the RETIRED mask,
       DRAIN_STATUS, the DRAIN_DONE interrupt and the audit (no entry on die
       5) are checked, and no PROGRAM, ERASE or host READ may reach die 5.
       Then every READ of die 5 fails in the NAND model, power is cut, and
       REPLAY must rebuild without a format, with every LBA reading its
       token and no media error
   * - dr20_retire_victim
     - DIE_RETIRE of the die (4 to 7) of the first GC relocation READ, posted
       in the cycle that READ is seen, then traffic; the same checks after the
       completion
   * - dr20_retire_root
     - DIE_RETIRE of the root candidate die that took the newest root, a
       further CHECKPOINT round, then the die unreadable across a power cycle
       as in dr20_retire_io
   * - dr20_retire_cut
     - power cut at a random point of a die 6 drain. After REPLAY either die
       6 is in service and a new DIE_RETIRE completes, or it is retired and
       the drain finishes; the audit and a READ of every LBA follow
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
small geometry with no backpressure. Each was measured on the RTL of its own
run, not all on this tree, and the FLUSH and journal rows come from RTL
before GC and the REPLAY rebuild and were not run again.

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
   * - WA of the block, greedy, over the second fill (whole run); 549,836
       units programmed, of which 125,123 relocated, 10,824 padding, 1,133
       journal and 7,252 checkpoint, summary and root
     - 1.686 (1.356), 1.186 times the model's, so the target is missed; the
       command of measure-wa-greedy run directly on an earlier build (6.6
       million cycles)
     - at most 1.10 times the model's
     - measure-wa-greedy
   * - WA of the block, cost-benefit
     - not run
     - at most 1.10 times the model's
     - measure-wa-cb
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
   * - top-level tests
     - 48 of 64 pass; the 16 in ``dv/tests/cases/top_known.list`` fail for
       the reasons given there (GC at the pool floors, GC that does not go
       idle, DIE_RETIRE not decoded)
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

Coverage
--------

``make coverage`` builds the top-level testbench with Verilator line coverage
(``--coverage-line``), runs the top-level tests, merges the coverage files with
``verilator_coverage`` and prints, per unit folder under ``rtl/`` and in total,
the points hit, the points and the percentage. Verilator's line points include
one point for each arm of every ``if``, ``else if``, ``else``, ``case`` item
and ``?:``, so the figure covers branches as well as lines. A point counts as
hit when any instance of its module hits it. Points in the bound checkers
under ``dv/sva/`` are not counted, and the script's exclusion list is empty.
The target fails when the total is below 90%, when a run does not pass, or
when no figure is produced. Without ``COV_TESTS`` it runs every test of
``dv/tests/cases/top.list`` not listed in ``dv/tests/known_failures.txt`` (47
when this was measured). ``COV_BUILD=0`` measures the testbench already built.

The figures below come from one run of ``make coverage COV_BUILD=0
COV_TESTS="..."`` on a subset of 19 of those 47 tests, chosen to reach every
unit in a short run: write_read, read_outcomes, trim_small, flush_durability,
mixed70, errors, dup_tag, cfg_ops, cfg_unsupported, cfg_errors, checkpoint,
apb, uncorrectable, bad_blocks, measure_hit_latency, gc_race,
shrink_inflight, delete_inflight and dr02_ckpt_copy. The other 28 passing
tests were not run, because the full list takes about an hour of CPU. The
testbench was built before the last allocator and GC changes of this tree,
and on that build gc_race failed its closing audit (GC relocation never
stopped through six attempts). Its coverage file is still
merged, and the target failed on that run as well as on the total. The total
is 89.6%, below the 90% the requirements ask for.

.. list-table::
   :header-rows: 1

   * - unit
     - points hit
     - points
     - percent
   * - alloc
     - 465
     - 511
     - 91.0
   * - cfg
     - 363
     - 441
     - 82.3
   * - cmd_in
     - 419
     - 426
     - 98.4
   * - common
     - 94
     - 96
     - 97.9
   * - csr
     - 118
     - 147
     - 80.3
   * - ddr_arb
     - 31
     - 37
     - 83.8
   * - gc
     - 372
     - 427
     - 87.1
   * - jrnl
     - 1,085
     - 1,231
     - 88.1
   * - mapc
     - 519
     - 555
     - 93.5
   * - sbt
     - 438
     - 497
     - 88.1
   * - sched
     - 246
     - 252
     - 97.6
   * - trim
     - 104
     - 105
     - 99.0
   * - wbuf
     - 136
     - 138
     - 98.6
   * - wl
     - 68
     - 115
     - 59.1
   * - total
     - 4,458
     - 4,978
     - 89.6

``rtl/top`` has no coverage point, because ``bft_top`` only connects the
units. Every wear-leveling test is still a known failure, so no passing test
exercises wl and its figure stays low.

Planned tests
-------------

DR-19 has no top-level test yet. The DR-20 case and the GC victim case are
dr20_retire_io, dr20_retire_root and dr20_retire_victim in the table above.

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

Findings
--------

Each row is a case where the block and the specification disagree on the
RTL of this tree, from the last run of each test. Faults found earlier by
these tests and since fixed are not listed.

.. list-table::
   :header-rows: 1
   :widths: 14 30 28 28

   * - test
     - stimulus
     - expected
     - seen
   * - pool_exhausted, gc_program_fail, gc_checkpoint, dr01_pacing_stop,
       dr18_fail_queued, commit_busy, wl_static_skew, wl_grown_bad
     - 15 data superblocks, GC_TUNE reserve 1 to 3, random single-unit
       writes with every stream open, with PROGRAM_FAIL, CHECKPOINT rounds,
       commits or injected failures
     - GC keeps the pool above the host floor and every write completes
     - host writes stall at FREE_SBS 1 to 3 while GC keeps relocating
       victims that hold 440 to 508 of 512 units, so each frees about what
       its relocation consumes (dr01_pacing_stop: 5,531 units, 22 victims,
       7,188 units relocated)
   * - dr05_held_relocation
     - one GC program held for 300,000 cycles
     - host writes go on
     - the held program keeps a host superblock from closing, its stream's
       second P2L area stays busy, and the stream cannot open a third
       superblock within the test's limit
   * - gc_race, gc_tune_traffic
     - GC active under host writes and trims, then the host idle and a
       closing audit
     - GC stops above GC_TUNE high, so the audit sees a quiet block
     - NAND work never stops through six audit attempts, and the audit
       fails with a note that the count comparison may be torn
   * - wl_retire_errors, dr20_retire_io, dr20_retire_victim,
       dr20_retire_root, dr20_retire_cut
     - DIE_RETIRE before REPLAY, of a die beyond the geometry and of good
       dies
     - the statuses and the drain of the specification
     - every DIE_RETIRE completes UNSUPPORTED, because the operation is not
       decoded in bft_cfg
