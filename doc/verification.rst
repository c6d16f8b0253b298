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
       LBA's latest data, program sources that hold data; once the block has
       taken a PROGRAM_FAIL status for a plane of a data or map/journal
       block, no PROGRAM whose header beat follows it names that plane of
       the block until the block is erased (a power cut clears this, because
       a block whose BAD_BLOCK record was not durable is used again)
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
* each namespace extent lies at one GMI extent (learned from the data),
* PAD_UNITS equals the units that the channel controllers took from the pad
  handle since the last reset or COUNTER_CLEAR. The counter may see a pad
  unit a little before its PROGRAM reaches the port, so a difference stands
  only once it holds over 4,096 cycles with every channel idle and no
  PROGRAM. If no such stretch comes within 40,000 cycles, the audit notes
  that it did not compare.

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

Summary records
~~~~~~~~~~~~~~~

The tests of summaries written again (summary_fail_cut, summary_reclaim,
dr25_double_cut, dr25_cut_in_replay and summary_set_record) also watch the
NAND ports. Every journal unit programmed is parsed once per power cycle, and
each SUMMARY_SET record in it is checked when its unit is programmed:

* The superblock holds host or GC data since its last erase.
* The address is a good position of the geometry, in a superblock that holds
  no host or GC data, so on the map/journal stream.
* The erase count lies in the range that the erases of the superblock seen at
  the ports allow. An erase counts as certain when it belongs to the current
  power cycle or when a FLUSH was accepted in its power cycle more than
  20 tBERS + 20,000 cycles after its last ERASE. Any other erase may have lost
  its SB_ERASE record to the cut, so it widens the range by one, and so does
  an erase of the superblock since the summary was programmed.
* Summary units 0 to ``pages - 1``, walked from the address in placement order
  of the holding superblock (bad blocks skipped), are all on NAND and none is a
  journal unit.
* Word ``die * 16 + plane * 4 + unit`` of summary unit k, for every unit of
  page k of the superblock that holds a token of the current namespace
  generation, is either the pad 0xFFFFFFFF or the GMI of that token (its low
  20 bits the LBA's, its extent the same for every LBA of one namespace
  extent). A unit that holds the latest token of its LBA, with no second copy
  on NAND, must have its GMI. For a record appended in REPLAY this is judged
  after the recovery check has rebased the model, because until then the
  model's latest token may be a write that the cut lost.

The record layout checked is the one of the formats (Records), with the erase
count in bits 57:42. An erase of a superblock that still holds the latest
summary (from a SB_CLOSE or SUMMARY_SET record) of a superblock that holds the
only copy of some LBA's latest token fails as well. Only a summary that durable
state names is held this way. A REPLAY writes nothing that a later REPLAY needs
until its closing root, so a SUMMARY_SET record that a REPLAY appended and that
no root of the same power cycle followed names nothing, and the address named
before it stands. The content check is also
run on the summary that every SB_CLOSE record names, which is how it was
tried on the block before any SUMMARY_SET record existed.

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
STREAM_MAP and CHECKPOINT. DIE_RETIRE is not sent. The user capacity is the
capacity limit (interface specification, Capacity rule) at the highest level
that the run sends to GC_TUNE (high 22), rounded down to 4,096 units, which is
176,128 units on the small geometry. So every GC_TUNE it sends is legal, and a
create or grow past the user capacity is not sent. Without power cuts the run
lasts ``--cycles`` (400,000). Every completed commit must take at most 50,000
cycles from acceptance to completion, and none may answer UNSUPPORTED.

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
power-cut rule and the audit, after every cut. The run stops at the first
failure. Unless ``--max-cycles`` is given, the watchdog of such a run is
1,500,000 cycles plus twice the cut gap per cut, because a REPLAY after a cut
takes up to about a million cycles at the default NAND times. The
requirements' run and two more seeds form ``make soak``:

.. code-block:: sh

   bressay_sim --workload mixed70 --reconfig-every 100000 --powercuts 50 --seed 3
   bressay_sim --workload mixed70 --reconfig-every 100000 --powercuts 50 --seed 4
   bressay_sim --workload mixed70 --reconfig-every 100000 --powercuts 50 --seed 5

Seeds 4 and 5 of the soak (``make soak SOAK_SEEDS="4 5"``, the same
harness build) passed on the RTL of this tree, side by side: seed 4 had 50
power cuts, 16 of them inside REPLAY, over 24.2 million cycles in 3,996 s,
and seed 5 had 50 (17 in REPLAY) over 28.1 million cycles in 4,606 s. Every
recovery check held, every audit was clean and no flushed write was lost.
Seed 3, the longest (about 45 million cycles), was not run on this tree for
time.

Tests
-----

The list is ``dv/tests/cases/top.list``. Every test boots the block the way
the firmware does (reset, geometry, user capacity 0x20000, L2P base, pad
handle, bad blocks, REPLAY, NS_CREATE of namespace 1 with 0x18000 units on
the small geometry) unless it says otherwise, and ends with the audit. The
durability check runs after every FLUSH of every test. Most tests run the
NAND array at a quarter of its default times (``--fast-nand``: tR 500, tPROG
2,000, tBERS 5,000, a 16-cycle transfer) to keep the suite short, and the GC,
recovery and DIE_RETIRE tests, whose cost is NAND time, and the command,
trim and configuration tests whose subject is not NAND timing, at a twentieth
(``--quick-nand``: tR 100, tPROG 400, tBERS 1,000, a 4-cycle transfer, still
slower than the block's own pipeline). The tests whose subject is timing
(write_read, group_timeout, suspend, commit_busy and the measurements) keep
the defaults. program_fail runs at ``--fast-nand``, because its subject is a
program failure while other dies are busy, which the shorter times keep.

The GC and DIE_RETIRE tests run the small pool: 20 blocks per plane and 4
pages per block, so 19 pool superblocks of 508 data units. Each is set up at
the tightest legal configuration of the capacity rule, GC_TUNE low 4, high 5,
reserve 2 sent after REPLAY and before NS_CREATE, and USER_CAPACITY and
namespace 1 at the capacity limit of those levels, 1,428 units, so with
exactly the minimum spare. A test that retires a die takes the limit with
that die retired (1,248 units), and one that grows bad blocks the limit with
those blocks bad. The superblocks that the rule holds out of the pool start
free, so GC starts only after about four fills, and the GC tests write until
GC has relocated a unit before their own phase. Tests that need a namespace
of more than one extent (epoch_record_order, dr12_resize_cut,
dr21_shrink_grow) run 256 pages per block, whose limit of 3,168,256 units at
the reset GC_TUNE holds a user capacity of 0x300000.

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
     - the small pool, GC_TUNE low 2, high 3, reserve 1 (the same limit as the
       boot levels and the lowest reserve), every host stream open, random
       writes of twice the namespace with no FLUSH, ending with the audit
       (the design review's free-pool case)
   * - gc_race
     - the small pool, random writes until GC relocates, then two fills and
       on until each case has occurred twice, during which a WRITE or TRIM of
       an LBA is sent when GC's relocation READ of that LBA is seen, and when
       its relocation PROGRAM is seen (before the flip). All four
       combinations must occur, then the audit
   * - gc_program_fail
     - the small pool, PROGRAM_FAIL on page 2 or later with at least two
       other dies busy, then writes until GC relocates and one fill more; the
       superblock must be erased by priority GC, then the audit
   * - gc_checkpoint
     - the small pool, writes until GC relocates, then six CHECKPOINT rounds
       posted while random writes with 2% FLUSH run and GC erases; durability
       after every FLUSH, audit
   * - gc_tune_traffic
     - the small pool with GC running, six GC_TUNE operations under writes:
       five with levels whose limit is the namespace (low and reserve
       changing, high at most 5, policy alternating) each commit OK within
       50,000 cycles, and one with high 7 completes NO_CAPACITY with the epoch
       unchanged; audit
   * - dr01_pacing_stop
     - the small pool, GROUP_TIMEOUT at its maximum, four streams open,
       writes until GC relocates and two fills more with no FLUSH; must
       finish (no 200,000-cycle stall) and pass the audit
   * - dr05_held_relocation
     - the small pool, the first relocation PROGRAM held 150,000 cycles while
       the host overwrites everything live in its victim; the victim must not
       be erased while the relocation is held, and after reuse the audit
       holds
   * - dr17_reserve_streams
     - the small pool (reserve 2); writes until FREE_SBS is 3, then two
       256-unit WRITEs on streams mapped to open superblocks 0 and 1, no
       FLUSH; both complete and the audit holds
   * - dr18_fail_queued
     - the small pool, a host PROGRAM of superblock X held 150,000 cycles on one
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
       NO_CAPACITY (create and grow past the user capacity, and a GC_TUNE of
       high 48, whose limit is below the user capacity), BAD_STATE (REPLAY
       with I/O enabled), an error for resize and delete of an inactive
       namespace and for bad GC_TUNE values; the epoch never moves
       (DIE_RETIRE statuses are in wl_retire_errors)
   * - commit_busy
     - default NAND times, the small pool with namespace 1 256 units below
       the limit, filled once, so GC, erases and pacing are active, QD 128
       with 70% READs of programmed data; NS_CREATE of 256 units, a shrink
       and a grow of namespace 1, GC_TUNE and NS_DELETE each commit within
       50,000 cycles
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
   * - replay_unmapped_run
     - one unit deep in each of 24 map page groups of a one-extent namespace,
       CHECKPOINT, so the round writes 384 map pages that begin with UNMAPPED
       entries, then journaled writes and FLUSHes and a cut; every flushed
       write must be replayed and REPLAY must meet positions that read ERASED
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
       namespace 1 at its limit of 714 units, the first half written once
       and up to 24,000 single-unit writes over the rest in bursts of 512,
       WL_CTRL threshold 4 and WL_RATE 1,024. After each burst the host
       rests until FREE_SBS is above the high watermark (at most 32,768
       cycles) and then for WL_RATE more. The erase-count spread must stay
       within its bound at every sweep pass (see Wear leveling below). The
       run ends once the hottest superblock is two erases past the bound,
       so that a run without wear leveling would fail, and WL_MOVES must
       rise
   * - wl_hot_fills
     - the same pool and namespace, written once, then its first quarter
       (178 units) rewritten in whole fills of single-unit writes in a
       fresh random order, each fill followed by a FLUSH and the same rest,
       WL_CTRL threshold 2 and WL_RATE 1,024. The spread must stay within
       its bound at every sweep pass, the audit runs every 16 fills, and
       the fills go on (16 to 240) until the hottest superblock is two
       erases past the bound. WL_MOVES must rise and every LBA reads back.
       It runs in ``make test-long`` (``dv/tests/cases/top_long.list``),
       outside CI, because it takes about a million cycles
   * - wl_grown_bad
     - the small pool with room for ten grown bad blocks in the capacity
       rule, 70% writes, up to six PROGRAM_FAIL and four
       ERASE_FAIL on random blocks (never block 0, at most one per
       superblock), an audit after each of six phases and a READ of every
       LBA at the end. GROWN_BAD rises by the number of distinct blocks
       that failed, and PROGRAM_FAILS and ERASE_FAILS by the failures
   * - wl_retire_errors
     - the small pool with USER_CAPACITY at the limit of eight dies and
       namespace 1 at the limit of seven: DIE_RETIRE before REPLAY
       (BAD_STATE), of die 8 and 63 (BAD_ARG), of die 2 (NO_CAPACITY, the
       user capacity breaks the rule with the die retired), then with
       USER_CAPACITY lowered to the limit of seven dies: die 6 (OK), die 7
       posted behind it (BUSY) and die 6 again (BAD_STATE). The epoch and the
       RETIRED mask move only for die 6
   * - dr20_retire_io
     - the small pool at the limit of seven dies, filled once, a CHECKPOINT
       round, DIE_RETIRE of die 5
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
   * - dr19_retire_walk_cut
     - DIE_RETIRE of the die that holds the next map/journal position, writes
       and FLUSHes until the journal enters a superblock opened without that
       die, one more FLUSH, then a power cut during the drain. After REPLAY
       every flushed write reads back, the die is still retired and the drain
       finishes
   * - mj_reclaim_rounds
     - the small pool, writes with a FLUSH in one
       command of 30 and CHECKPOINT rounds back to back, then the host idle
       and ten more rounds. The number of superblocks in state MAPJ must fall
       to at most MJ_RECLAIM, and FREE_SBS must never reach zero while the
       host is idle
   * - mj_reclaim_cut
     - as mj_reclaim_rounds, with power cuts at random points of the rounds
       after the host stops; every flushed write reads back after each REPLAY
   * - gc_idle_quiet
     - random overwrites on the small pool until GC relocates and one fill
       more, then the host idle: within ten windows NAND must stay idle for a
       window with GC_VICTIMS unchanged, then the audit. The window is the
       larger of four group timeouts and 150 program times (65,536 cycles at
       ``--quick-nand``)
   * - cap_refusal
     - configurations that break the capacity rule, each REPLAYed without a
       namespace: 16 blocks per plane with 4, 2 and 16 pages (15 pool
       superblocks, limit 0) at the user capacities and GC_TUNE levels that
       the small-pool tests used before, and the small geometry at user
       capacities 0x800000, 0x300000 and 0x40000 (limit 198,016). IO_ENABLE
       must read 1 with HOST_ENABLE clear, CAP_STATUS.USER_OVER, CAP_LIMIT
       as the rule gives and the CAP_USER interrupt must show, NS_CREATE and
       each GC_TUNE complete NO_CAPACITY, the epoch and ACTIVE_UNITS stay,
       and a READ stays unaccepted. On the small geometry a legal user
       capacity then lets the READ in (NS_INACTIVE) and a namespace run
   * - dr25_open_cut_summary
     - the small pool with streams 0 and 1 on two host superblocks, random
       writes until GC relocates and then until a host and a GC superblock
       hold data with no summary, FLUSH, CHECKPOINT, and a power cut as its
       first completion arrives. A unit programmed from the P2L region is a
       summary unit, so the superblocks open at the cut are those with live
       data and no whole summary on NAND. After REPLAY random writes go on
       until every superblock with live data and a valid count has been
       erased (a GC copy whose flip was not durable holds a latest token
       too, but no count). SUMMARY_SCANS must stay 0, SUMMARY_WRITES must
       reach the number of those superblocks that were open at the cut, and
       every LBA reads its token. The P2L areas are checked as in
       p2l_open_cut
   * - p2l_open_cut
     - the cut of dr25_open_cut_summary, and the 16 P2L areas as REPLAY
       leaves them, copied from the DDR model when its completion arrives.
       Once the recovery check has settled the reference model, every
       superblock open at the cut must match one area of its own: the word
       ``page * 1024 + die * 16 + plane * 4 + unit`` of each NAND unit that
       holds the latest token of its LBA is that LBA's GMI (or, for a token
       with two copies on NAND, either that or all ones) and every other word
       of the first ``reg_geom_pages`` units is all ones. Then every LBA
       reads its token and the audit is clean
   * - dr24_summary_fail
     - the small pool with room for one grown bad block, filled once, then
       random writes until the program of a data superblock's summary runs.
       That program fails on the plane that holds the summary, and writes
       go on until the superblock is erased. PROGRAM_FAILS and GROWN_BAD
       must read 1, SUMMARY_WRITES at least 1 and SUMMARY_SCANS 0, and
       every LBA reads its token
   * - dr24_retire_summaries
     - the small pool at the limit of seven dies, filled once and written
       until three closed data superblocks hold a summary, then DIE_RETIRE of
       the die that holds most of those summaries under mixed traffic.
       SUMMARY_WRITES must reach the number of those superblocks that the
       drain did not erase. The die is then unreadable across a power cycle,
       and writes go on until every superblock with live data and a valid
       count has been erased. SUMMARY_SCANS must stay 0, every LBA must read
       its token with no MEDIA outcome, and no PROGRAM, ERASE or host READ
       may reach the die after its drain
   * - summary_uncorrectable
     - the small pool, summary unit 1 of every closed data superblock
       unreadable until the first GC read meets one, after which only that
       victim keeps its mark. Writes go on until the victim is erased.
       SUMMARY_SCANS must read exactly 1, GC_LOST 0, and every LBA reads its
       token
   * - summary_fail_cut
     - as dr24_summary_fail, with the writes after the failure in short
       runs, each with a FLUSH, until the superblock's SB_CLOSE record is
       on NAND and durable. Its summary address must lie outside the
       superblock. A power cut follows before GC erases the superblock
       (the failure queues it for priority GC, so GC may have begun on
       it). After REPLAY, which turns every map/journal superblock into an
       erasable one, writes go on until every data superblock with counted
       data has been erased. SUMMARY_SCANS must stay 0, SUMMARY_WRITES must
       reach 2 (read before the cut and at the end, because the power cycle
       clears it) and every LBA reads its token
   * - summary_reclaim
     - as summary_fail_cut up to REPLAY, then MJ_RECLAIM 0 and CHECKPOINT
       rounds until the superblock that holds the failed superblock's
       latest summary closes as a map/journal superblock, is released and
       is erased at the NAND ports. The writes during the rounds go to 64
       LBAs and a FLUSH is one command in 30, so that GC picks their
       superblocks first. The cut is needed because GC takes a superblock
       queued for priority GC at its next run, before any reclaim. The
       failed superblock must still hold data at that erase, its latest
       summary must then lie in another superblock, and after GC of it
       SUMMARY_SCANS must read 0, SUMMARY_WRITES at least 3 (summed over
       both power cycles), and every LBA reads its token
   * - dr25_double_cut
     - as dr25_open_cut_summary, with a second power cut one cycle after
       the first REPLAY completes, before GC can run, and a second REPLAY.
       SUMMARY_SCANS must stay 0 through GC of every superblock with
       counted data. Each superblock open at the first cut that holds
       counted data must have a SUMMARY_SET record from the first REPLAY
       (rebuilt) and one from the second (copied forward), and
       SUMMARY_WRITES, cleared by the power cycle, must reach their number
       after the second
   * - dr25_cut_in_replay
     - as dr25_open_cut_summary, with power cuts inside the first REPLAY:
       after 1 to 4 of its NAND programs, at a random cycle between its
       request and that first cut, after 5 to 8 of its programs, and after
       9 to 64 (this one lands only if REPLAY programs that much). At least
       three must land. After a clean REPLAY, SUMMARY_SCANS must stay 0 through
       GC of every superblock with counted data, and every LBA reads its
       token
   * - summary_set_record
     - a failed summary, then the cut of dr25_open_cut_summary and REPLAY,
       then MJ_RECLAIM 0 with CHECKPOINT rounds under random writes until
       every map/journal superblock that held a summary after REPLAY has
       been erased, and GC of every superblock with counted data. REPLAY
       must append at least one SUMMARY_SET record for each superblock open
       at the cut with counted data, and one for the failed superblock if
       it holds counted data after REPLAY. SUMMARY_SCANS must stay 0
   * - spare_write_protect
     - the small pool with USER_CAPACITY and namespace 1 at the limit of
       1,428 units, filled once, then five grown bad blocks from a host
       program failure and an erase failure in turn, one superblock each.
       After each, CAP_LIMIT, CAP_FLOOR, ACTIVE_UNITS, CAP_STATUS, the three
       level interrupts and HOST_ENABLE must match the rule for that many bad
       blocks (limit 1,428 less 16 a block, floor 1,500 less 16 a block).
       Every failure takes the limit below USER_CAPACITY, and USER_OVER
       stays clear, because a grown bad block never sets it, so host
       commands go on with SPARE_LOW set. The fifth takes the
       floor to 1,420, below the namespace, and no WRITE accepted before it
       may complete WRITE_PROTECT. Then WRITEs and TRIMs, including one past
       the range and one of an inactive namespace, must complete
       WRITE_PROTECT, while FLUSH, a READ of every LBA and CHECKPOINT work,
       before and after a power cycle. A shrink to the limit must end both
       conditions, and writes run again
   * - badmap_replay
     - the small pool with two factory bad blocks loaded over APB and room
       for seven grown ones. Four failures (host program and erase in turn,
       one superblock each) before a CHECKPOINT, three more after it with
       CKPT_LENGTH 0 and no root written before the cut, so they are in the
       journal alone. Before the cut and after REPLAY, the bad-block count of
       every superblock in the debug window must equal the testbench's own
       record of factory and injected bad blocks, and CAP_LIMIT and
       CAP_FLOOR the rule for their sum. Writes then run until every failed
       superblock was erased again, and no PROGRAM or ERASE on the NAND
       ports may name a bad block. Every LBA reads its token and the audit
       is clean
   * - pfmulti_page2
     - 8 dies of 4 planes, 24 blocks of 4 pages, GC_TUNE low 4, high 5,
       reserve 2 and a namespace at CAP_LIMIT. For 150,000 cycles, random
       4-unit WRITEs at QD 64 on streams 0 to 3 (WRITE_PROTECT allowed once
       the failures pass the floor), tPROG 300 to 600 cycles, and
       PROGRAM_FAIL on half of the data programs of page 2 at a random plane
       of the mask, so open superblocks of several streams lose blocks of
       one die within a few programs. A failed block fails again when
       programmed. Then FLUSH, a READ of every LBA, PAD_UNITS against the
       NAND model and the audit. Every fault of the run is reported at its
       end, the PROGRAMs that reached a failed plane first
   * - pfmulti_plane1
     - as pfmulti_page2 on 2 dies of 1 plane, 96 blocks of 16 pages, a
       namespace at half of CAP_LIMIT, WRITEs of 1 to 8 units at QD 32 and
       the NAND times of ``--quick-nand``, with PROGRAM_FAIL on one in ten
       data programs of pages 2 to 13
   * - pfmulti_pad
     - as pfmulti_plane1 with a FLUSH after every fourth WRITE, so that
       groups waiting in the die queues carry padding, and no failure on a
       die within 30,000 cycles of the one before, so that each failed block
       is the only one of its die. Its subject is PAD_UNITS
   * - default_geometry
     - 64 dies, 4 planes, 1,024 blocks and 2,304 pages, a namespace of one
       extent: 8-unit WRITEs at both ends, every sixty-fourth of the range
       and random LBAs, FLUSH, READs, TRIMs, 200 random commands, FLUSH and
       READs again, then the audit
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
small geometry with no backpressure. The latency and the READ, WRITE and
mixed rows at short NAND times were measured on this tree. The others were
measured on the RTL of their own run, and the FLUSH and journal rows come
from RTL before GC and the REPLAY rebuild and were not run again.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 14

   * - figure
     - measured
     - target
     - make target
   * - cycles from ``s_cmd`` acceptance to the ``m_nand`` READ header, map-cache
       hit on an idle die (worst and median of 15)
     - 23 and 23
     - at most 24
     - measure-latency
   * - cycles per translated READ command, 90% of LBAs in 512 hot segments,
       220-cycle DDR, QD 256 (hit ratio 90.2%)
     - 1.29
     - at most 4
     - measure-read
   * - cycles per command, sequential 4 KiB READs in one granule at QD 64
     - 1.00
     - at most 4
     - measure-read
   * - cycles per translated WRITE command, 90% hits (94.9%), 220-cycle
       DDR, short NAND times
     - 2.89
     - at most 4
     - measure-write
   * - the same at the default NAND times (program-bound, for reference)
     - 39.0
     - none
     - measure-write, default times
   * - cycles per translated command, mixed 70/30, 90% hits (92.5%),
       220-cycle DDR, short NAND times
     - 1.65
     - at most 4
     - measure-mixed
   * - FLUSH latency after 64 random 4 KiB WRITEs (median and worst of 6)
     - 19,452 and 19,495 cycles
     - none
     - measure-flush
   * - journal bytes per host unit, random 4 KiB WRITEs with a FLUSH every 256
       commands; NAND units programmed per host unit, no GC
     - 21.3; 1.18
     - none
     - measure-journal
   * - WA of the C++ GC model, ``--workload randwrite --fills 2 --seed 11``,
       namespace 202,752 units (7.68 of 9.9 of raw), reserve 4, greedy (whole
       run, and over the second fill)
     - 1.211 and 1.422
     - reference for the WA target
     - measure-wa-greedy (model line)
   * - WA of the block, greedy, over the second fill (whole run); see
       Write amplification for the units of each kind
     - 1.5869 (1.3054), 1.116 times the model's 1.4217, so the target is
       missed (7.0 million cycles)
     - at most 1.10 times the model's
     - measure-wa-greedy
   * - WA of the block, cost-benefit, over the second fill (whole run)
     - 1.5973 (1.3107), 1.123 times the model's 1.4220, so the target is
       missed (7.0 million cycles)
     - at most 1.10 times the model's
     - measure-wa-cb
   * - translated commands and AXI read beats per cycle with GC active
     - not run
     - at most 4
     - measure-gc-throughput
   * - p99.9 latency rise during commits, longest commit
     - p99.9 of the 1,138 commands accepted during commits 36,237 cycles,
       against 98,756 for the 2,587 commands of the same run without
       reconfiguration (no rise); longest commit 29,378 cycles
     - 4,096 and 50,000 cycles
     - measure-reconfig
   * - top-level tests
     - all 122 tests of the CI list pass, and
       ``dv/tests/cases/top_known.list`` is empty. The 11 tests of ``make
       test-long`` pass on this tree (both runs on the harness without
       counters)
     - all
     - test
   * - model self-test (devices, reference model with epochs and rebase, GC
       model, journal decoder)
     - 5 of 5 pass
     - all
     - sim-selftest

The tests were run two at a time on a machine shared with other builds. The
harness simulates about 6,000 cycles per CPU second, and about 2,400 when it
is built with line and cover-point coverage. A GC test at the legal pool now
takes 100,000 to 460,000 cycles (it used up to 2.9 million before, at
``--fast-nand`` on the 15-superblock pool), and a recovery after a cut takes
250,000 to 350,000 cycles on the small geometry, which sets the cost of the
power-cut and DIE_RETIRE tests.

Write amplification
-------------------

The WA target compares the block with the C++ GC model on the same writes
(``--geom small --workload randwrite --fills 2 --seed 11 --report wa``):
uniform random 4 KiB writes to a namespace of 202,752 units, 99 superblocks
of the 127 usable. Both sides get the same geometry and factory bad blocks,
the same policy, seed and write sequence, and a reserve of 4 (the block runs
GC_TUNE low 6, high 8, reserve 4). The model packs host writes into one open
superblock and relocations into another. When it opens a superblock with at
most 4 free, it collects the emptiest closed superblock (greedy), or the best
by (1 - u) x age / (1 + u) with the age in units programmed since the close
(cost-benefit), until 5 are free. It programs nothing but data. The block
counts every unit it programs. ``make measure-wa-greedy`` and ``make
measure-wa-cb`` print both figures, with the geometry, policy, reserve and
seed, on one ``MEASURE WA`` line, and fail when the block's WA is more than
1.10 times the model's.

The figure is taken over the second fill. The window opens when the host has
submitted one namespace's worth of units and closes when the last write has
completed and every write handle is released, before the closing audit. A
fill counts units, not LBAs, so random writes leave about 1/e of the LBAs
unwritten. At the start of the window 127,994 of the 202,752 LBAs hold data
(the ``REPORT wa window starts`` line), so the window covers the approach to
steady state rather than writes to a full drive. The model's window starts
at the same unit. Writes after two complete fills would need a third fill
with the window on it, and that run has not been made. The whole-run figures
are printed as well.

Besides the two WA lines, the run prints these lines for the second fill:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - line
     - content
   * - ``REPORT wa window starts``
     - the LBAs of the namespace that hold data and the host units
       acknowledged when the window opens
   * - ``REPORT wa window rtl``
     - units programmed by kind, host data among them. Padding is split by the stream of the
       superblock it lands in (host, GC, map/journal). A unit taken from DDR
       is journal when it starts with the journal magic, root in block 0,
       summary in a superblock that holds host or GC data, and checkpoint
       otherwise
   * - ``REPORT wa victims rtl``
     - victims, seen at the NAND ports by the first summary or relocation
       READ of a closed data superblock, and GC_VICTIMS. The valid count of
       each is read through DBG_SBT as soon as its first READ is seen, while
       it is still a VICTIM. Units relocated per victim come from
       GC_RELOCATED and GC_VICTIMS
   * - ``REPORT wa held rtl``
     - means of samples taken every 4,096 cycles: FREE_SBS over APB, and from
       the programs and erases at the NAND ports the superblocks with nothing
       programmed since their erase, those with map/journal units only, the
       unprogrammed share of open data superblocks, and the victims between
       their first READ and their erase
   * - ``REPORT wa window model``
     - units relocated, victims, and the mean free count at each host write

.. list-table::
   :header-rows: 1
   :widths: 40 20 20

   * - second fill, greedy
     - block
     - model
   * - host units
     - 202,753
     - 202,752
   * - units programmed
     - 321,744
     - 288,258
   * - host data programmed
     - 202,800
     - 202,752
   * - units relocated
     - 102,481
     - 85,506
   * - padding units: host, GC, map/journal
     - 720, 255, 7,972
     - none
   * - journal units
     - 696
     - none
   * - summary units
     - 2,400
     - none
   * - checkpoint units
     - 4,340
     - none
   * - root units
     - 80
     - none
   * - victims chosen
     - 137 (GC_VICTIMS), 131 seen at the NAND ports
     - 117
   * - valid units of a chosen victim, mean
     - 787.3 (at its first READ)
     - 730.8
   * - units relocated per victim
     - 748.1
     - 730.8
   * - superblocks held out of the data pool, mean
     - FREE_SBS 4.72. Nothing programmed 5.43, map/journal only 2.36,
       unprogrammed share of open data superblocks 0.78, victims 1.09
     - free 6.79, and about 1 in the unprogrammed part of its two open
       superblocks
   * - WA
     - 1.5869
     - 1.4217

All figures in the table come from one run of ``make measure-wa-greedy``
on the RTL of this tree (7,032,261 cycles), which gave 1.5869 against the
model's 1.4217 (ratio 1.116). ``make measure-wa-cb`` on the same RTL gave
1.5973 against the model's 1.4220 (ratio 1.123). Both policies miss the
target. The figure of one seed moves by about 0.01 with any change in the
block's timing, so the held counts are the better guide to a change. On the
RTL before the map/journal reach changes of this tree (which left the GC
and pacing logic as it is), the same greedy run with ``--seed 12`` gave 1.5940 (model 1.4293, ratio 1.115)
and with ``--seed 13`` 1.5849 (model 1.4216, ratio 1.115), and the
cost-benefit run with ``--seed 12`` gave 1.6089 (model 1.4294, ratio 1.126).
The closing audit of both seed-11 runs found GC still relocating through its
six attempts, because GC goes on until the pool is above high once the host
stops, and their count comparisons showed superblocks apart by a relocation
group in flight.

The block writes 33,486 units more than the model, 0.165 of WA. The parts,
largest first:

#. Relocation, 16,975 units (0.084). The block takes 14 more victims, each
   with 17 units more to move. Each superblock held out of the data pool
   costs about 0.020 here (the model alone gives 1.4217 at reserve 4, 1.4405
   at 5, 1.4602 at 6 and 1.5009 at 8, with ``--model-only
   --model-reserve``). GC runs through the whole window and pacing keeps the
   free pool near the reserve (FREE_SBS 4.72 on average, where the model
   collects at 4 free and stops at 5), so the pool itself costs little. The
   block holds more than the model for other reasons. Map/journal
   superblocks hold 2.36 on average, and 0.71 more have nothing programmed
   but are out of the pool (5.43 less 4.72), the successor that the
   map/journal stream keeps parked among them. Victims hold 1.09, since GC nearly always
   has one in its scan and a victim is erased only after its last
   relocations flip and the journal is durable, while the model frees a
   victim at once. And every data superblock gives 16 of its 2,048 units to
   its summary, one superblock over the pool. These estimates add up to more
   than the measured relocation, because they are not independent and the
   model's free count is high early in the window.
#. Map/journal padding, 7,972 units (0.039). That is about 11
   pads for each of the 696 journal units, so nearly every journal unit
   is programmed in a group of its own. A journal unit is closed early and
   marked urgent at every read fence of the GC erase gate, at every
   checkpoint record and at every NEXT_MAP_SB record, and the group that
   holds an urgent unit is padded at once. The other groups are padded by
   GROUP_TIMEOUT (16,384 cycles), in which only about three journal units
   arrive at this write rate.
#. Checkpoint units, 4,340 (0.021), about 22 times the 198
   units that the namespace's map takes. With MJ_RECLAIM 1 every
   map/journal superblock that closes is reclaimed, and each reclaim waits
   for two rounds, so the padding above, which fills map/journal
   superblocks, also drives checkpoint rounds. Each round's CKPT_START is
   forced out and its tail padded in turn.
#. Summary units, 2,400 (0.012), 16 for every data superblock closed
   in the window, part of the on-NAND format.
#. Host padding, 720 units (0.004), from pacing stops.
#. Journal units 696 (0.003), root units 80, GC padding
   255, and 48 units of host data that were acknowledged in the
   first fill and still buffered when the window opened.

Cost-benefit ranks the buckets by a constant table of (count class, age
class), and the model scores by its formula. On this tree the block's
cost-benefit run relocated 103,401 units over 132 victims (744.0 each),
padded 9,544 units and programmed 4,924 checkpoint units, 920, 597 and 584
more than its greedy run, while the model's two policies lie within 0.0003
of each other. Its victims held about
the same valid units at their first READ as greedy's (789.7 against 787.3),
and it held the same superblocks out of the pool to within 0.07.

Wear leveling
-------------

wl_static_skew and wl_hot_fills check the bound on the erase-count spread
that the wear-leveling unit description gives. The testbench takes each
superblock's erase count from the NAND model's own blocks (the highest over
its good blocks), leaves out superblock 0 and the superblocks whose units are
mostly map/journal units, and compares the spread with the bound once every
8 x GEOM_BLOCKS cycles (160 here), so at least once per sweep pass. It
measures E, the fewest cycles between two erases of one superblock, from the
ERASE operations at the NAND ports (leaving out superblocks that held
map/journal units), and n, the most superblocks at the lowest count at a
check with the spread above the threshold, and takes P as 40 x GEOM_BLOCKS.
A run fails when the spread passes the bound, and at the end when n x
(WL_RATE + P) was above E, because the bound does not hold then.

.. list-table::
   :header-rows: 1
   :widths: 22 14 16 12 10 16 10

   * - test and seed
     - cycles
     - hot units
     - erase counts
     - widest spread
     - bound (E, n)
     - WL_MOVES
   * - wl_static_skew, 61
     - 788,305
     - 10,240
     - 3 to 8
     - 5
     - 6 (9,854, 1)
     - 3
   * - wl_hot_fills, 64
     - 970,307
     - 12,816 in 72 fills
     - 3 to 6
     - 3
     - 4 (29,629, 4)
     - 5

Both pass on the RTL of this tree with ``--quick-nand``, wl_static_skew in
``make test`` and wl_hot_fills in ``make test-long`` (215 CPU seconds on the
harness without coverage counters). The rests between bursts are part of
the test, because the bound assumes that a named victim is erased within
WL_RATE cycles, and ``bft_gc`` holds a named victim back while GC runs for
space. Under writes that keep GC running for space all the time, wear
leveling is not promised to keep up, and no test covers that case.

Continuous integration
----------------------

``.ci/run`` installs what is missing and runs four timed stages: the README
test command ``make lint elab test``, then ``make coverage``, ``make formal``
and ``make mutants mutants-eqv``. Every stage runs even when one before it
failed, so one run reports them all. After each stage the script prints its
wall time and its CPU time, the user and system time of every process that
the stage started (the shell's ``times`` before and after the stage). It ends
with a table of both, per stage and in total, and exits non-zero when any
stage failed.

``make test`` runs ``scripts/run_tests.py``, which shares one pool of CPU
slots (``JOBS``, from ``nproc``) among the unit testbenches and the top-level
lists. Each unit target and each top-level test takes one slot. A unit target
compiles on two threads but runs its testbench on one, so a second slot would
stand idle through the run.

The top-level tests run on two builds of the harness. The tests of
``dv/tests/cases/top.list`` run on one with line, branch and cover-point
counters (``SIM_COV=1``, in ``build/sim``), and each writes its coverage file
to ``build/sim/dat``, which ``make coverage`` merges and reports without
running anything again. Every other test of the CI list
(``dv/tests/cases/top_fast.list``) runs on a build without counters
(``build/simfast``), because the counters roughly double the CPU time of a
run: write_read took 75 CPU seconds on the first and 39 on the second, side
by side. ``top.list`` was picked from the coverage files of a run of every
CI test on the coverage harness. The picks were made greedily by new points
per CPU second, first until every cover point that any test hit was hit,
which took 26 tests, and then until the line and branch total passed 93%,
which those 26 already did (93.8% by the pick's own count, against 94.4% for
all 69 tests of the old list). ``make coverage`` gives the figure that
counts. A new cover point goes with a test in ``top.list``.

Both harnesses build first, side by side, each on its share of the slots,
and no test slot is taken while a build runs. The tests then start from one
queue, the fast list first, as it holds the longest tests, then the coverage
list, each in its own longest-first order. A harness that does not build
fails every test of its list. At its end ``make test`` prints the CPU time of
the harness builds, of each unit target and of the top-level lists, and
``top_results.txt`` in ``build/sim`` keeps the CPU seconds of each top-level
test. ``SIM_COV=0`` builds a harness without the counters for other work
that needs no coverage (the soak and ``make test-long`` build their own that
way).

``make mutants`` runs each mutant on a copy of the tree against its catching
test, reads the output as it comes and stops at the first failing check or
assertion, since one is enough for a kill. The test column of
``dv/mutants/mutants.tsv`` names a unit target and, after a colon, one test of
its testbench (``unit-mapc:same_row``). The script then runs ``make unit-mapc
UNIT_TEST=same_row``, and the unit target passes the name to its testbench,
which runs that test alone. ``unit-mapc`` also builds only the testbench that
holds the test (``UNIT_TEST=ddr_arb`` for the arbiter). The named test is the
first one that failed when the row ran against the whole target, and a row
without a test name runs the whole target as before. The mutants of one
target run one after another in one copy named after the target, and their
testbenches are compiled through ccache, which ``.ci/run`` installs. Between two mutants of
the same target only the generated files that the mutated line changed are
compiled again (three of the seven large model files for row 10 of
``unit-mapc``), and the runtime library and the testbench come from the
cache. On the five ``unit-jrnl`` rows 72% of the compiler calls were cache
hits, and the run went from 614 to 391 CPU seconds (``scripts/mutants.py
run --jobs 1 3 6 14 17 18`` under ``/usr/bin/time``, without and with
ccache, on the loaded machine). A target with more rows than its share of
the jobs is split over several copies. The simulator of a stopped run is
adopted by the script (it is a child subreaper) and reaped at the end, so
its CPU time is counted in the stage, and the closing tally gives the CPU
minutes of all the mutant runs. With ``--jobs 1`` each result line also gives
the CPU seconds of its row.

Running the killing test alone matters most for the rows whose test came late
in its target: row 18 ran 28 ``unit-jrnl`` tests before ``xfill`` failed, row 2
ran 24 ``unit-wbuf_alloc`` tests before ``flush_lapses`` and row 17 ran 26
before ``ckpt_single_root``. The table compares the 27
active rows against their whole targets and against their killing tests
(``python3 scripts/mutants.py run --jobs 2`` under ``/usr/bin/time``, each
with an empty compiler cache, on the shared machine while other work kept it
loaded). Both runs killed every row. Most of what is left is the model
compilation of each mutant, because the killing tests are short. The longest
killing tests are ``unit-jrnl:format`` (row 3), where REPLAY never completes
and the test waits out its 4,000,000-cycle limit, and ``unit-mapc:random_mix``
(rows 13, 28 and 32).

.. list-table::
   :header-rows: 1

   * - run
     - CPU seconds
     - wall seconds
   * - whole target per row
     - 853
     - 433
   * - killing test per row
     - 683
     - 209

Harness speed
~~~~~~~~~~~~~

The top-level list on the coverage harness is most of the CI time, so that
harness is built for speed. Every assertion and cover point asks the
Verilator runtime on each evaluation whether it is enabled and whether its
pass is counted. These are calls into the runtime library, which a plain
``-O1`` build leaves out of line, and about a thousand cover-point instances
ask twice a cycle. A ``perf record`` of ``write_read`` put 21.5% of the run
in them (``VerilatedContext::assertCtlGet`` and ``assertOnMask``). We
therefore link the harness with link-time optimisation, compile the runtime
at ``-O2`` and let GCC clone each query for its constant arguments
(``-fipa-cp-clone``). The same profile then puts 6% there. ``SIM_LTO=0``
builds without it.

The lines of the bound checkers carry no line counters
(``dv/sim/coverage.vlt``), because ``make coverage`` never counts them. Their
cover points are kept. On ``write_read`` the coverage file then holds 480
fewer points, all of them checker lines, and every RTL point and all 175
cover points have the same counts as before. ``--x-assign unique`` stays,
because it gives every explicit X assignment a random value instead of a
convenient constant.

The table compares the two builds of the coverage harness (``make sim``
with ``SIM_JOBS=1``, then ``bressay_sim --test <name>`` with the options of
the list), in CPU seconds from ``/usr/bin/time``. Both ran side by side on
the shared 8-core machine while other jobs kept it loaded, so the absolute
figures run high. The load also moves them by up to 40% from one pair to
the next (powercut_rand_2 took 281 and 399 CPU seconds on the new build in
two pairs), so only the two figures of one row compare. The profile and the
pairs put the saving at 16% to 36% of a test.

.. list-table::
   :header-rows: 1

   * - run
     - ``-O1``, no link-time optimisation
     - link-time optimisation
   * - harness build
     - 295
     - 301
   * - write_read
     - 80
     - 59
   * - gc_race
     - 52
     - 44
   * - powercut_rand_2
     - 533
     - 399

A later ``perf record`` of mixed70 and replay_cut on the harness without
counters, built with debug information, shows no single hot spot. The 64
die queues of ``bft_sched`` take about 30% of the run, because Verilator
gives every instance its own copy of the queue's code. The next largest
items are the find-first search of ``bft_cfg_extents`` over its 2,048-bit
free map (3%), the ownership checker of the pool (2%) and the scheduler
checker's per-die fence arrays (about 4%, in non-blocking updates of arrays
with variable indices, which Verilator queues at run time). The checker now
updates each die's fences in a block of its own. Measured together with a
change to the pool checker that was not kept, this gave about 3% on mixed70.
A build with Verilator's ``-O3`` ran mixed70 in 20.2 CPU seconds against 19.9
for the ``-O1`` build (108,511 cycles), so the build keeps ``-O1``. The
device, reference and audit models of the testbench take under 2% of a
run.

Measured times
~~~~~~~~~~~~~~

The run below is ``taskset -c 0,1 ./.ci/run`` on a clean clone of the RTL of
this tree with an empty ``HOME``, so CI on two cores, while the soak ran on
other cores of the machine.

.. list-table::
   :header-rows: 1

   * - stage
     - wall seconds
     - CPU seconds
   * - test
     - 4,137
     - 8,204
   * - coverage
     - 3
     - 3
   * - formal
     - 256
     - 496
   * - mutants
     - 730
     - 1,215
   * - total
     - 5,135
     - 9,923

Every stage passed, and the run took 85.6 minutes on the two cores and 165
CPU-minutes, under the 120-minute limit but above the 110 CPU-minutes that
CI aims at. The test stage passed with 325 tests and 0 failures, and
``dv/tests/cases/top_known.list`` is empty. The two harness builds took 10.1
CPU-minutes, the eleven unit targets 15.5 (unit-jrnl 287 s, unit-sched 132,
unit-mapc 105, unit-wbuf_alloc 99, unit-sbt 90, unit-cfg 74, unit-cmd_in 54,
unit-trim 33, unit-wl 30, unit-csr 17, sim-selftest 12) and the 122
top-level tests 109.8, the longest limit_retire at 172 s. Coverage was 93.8%
(lines 99.9%, branches 92.7%) with 169 of the 176 cover points hit and the
other 7 excluded. The five proofs passed, and the mutant stage killed all 27
rows in 16.3 CPU-minutes, with both equivalence proofs passing.

Earlier runs, on earlier trees, follow.

Before the harness changes above, one run of ``.ci/run`` on the 8-core
machine, with the harness at plain ``-O1`` and while a synthesis and two long
simulations ran beside it, took 2,376 s (test 1,660 s, coverage 8 s, formal
357 s and mutants 351 s) and used 227 CPU-minutes, 156 of them in the
top-level list.

The run below is ``taskset -c 6,7 ./.ci/run`` on a clean clone with an empty
``HOME``, so CI on two cores, while the other six cores of the machine stayed
loaded by other work. It ran the tree with the harness changes above but
before the second harness, the ccache mutant runs and the summary and
spare tests. The figures are the stage table that ``.ci/run`` prints at its
end.

.. list-table::
   :header-rows: 1

   * - stage
     - wall seconds
     - CPU seconds
   * - test
     - 4,628
     - 8,611
   * - coverage
     - 7
     - 7
   * - formal
     - 409
     - 757
   * - mutants
     - 1,462
     - 2,653
   * - total
     - 6,506
     - 12,028

Every stage passed, and the run took 108 minutes on the two cores. Of the
test stage, lint took 19 s and elab 69 s, the harness build 6.1
CPU-minutes, the eleven unit targets 18.8 and the 78 top-level tests 117.1,
against 156 before. Coverage is unchanged at 95.7%, with 168 of the 175
cover points hit and the other 7 excluded. The mutant runs took 40.2
CPU-minutes of their stage and the two equivalence proofs the rest. They
were compiled without ccache, which came later. At the saving measured on
the ``unit-jrnl`` rows they would take about 26 CPU-minutes with it, but no
full run with ccache was made in it.

The run below is ``./.ci/run`` of the final tree on a clean clone with an
empty ``HOME`` on the 8-core machine, with nothing else running. It ran 93
top-level tests, 69 of them on the coverage harness and 24 on the harness
without counters.

.. list-table::
   :header-rows: 1

   * - stage
     - wall seconds
     - CPU seconds
   * - test
     - 1,685
     - 12,132
   * - coverage
     - 8
     - 8
   * - formal
     - 358
     - 741
   * - mutants
     - 624
     - 2,159
   * - total
     - 2,675
     - 15,040

Every stage passed: 285 tests and 0 failures, coverage 94.5% (lines 100%,
branches 93.6%) with 169 of the 176 cover points hit and the other 7
excluded, the five proofs, and 27 mutants killed in 31.6 CPU-minutes with
rows 11 and 16 proved equivalent. The tests that the earlier run also had took
30% longer here, because every REPLAY now rebuilds and writes summaries and
every round writes the bad-map units. No run of this tree on two cores was
made. At the 92% use of both cores that the two-core run above reached, its
251 CPU-minutes would take about 136 minutes there, over the 120-minute
limit. That is an estimate rather than a measurement.


.. list-table::
   :header-rows: 1

   * - target
     - CPU seconds
   * - harness build (``make sim``, coverage, link-time optimisation)
     - 366
   * - unit-jrnl
     - 258
   * - unit-mapc
     - 227
   * - unit-sched
     - 113
   * - unit-cfg
     - 103
   * - unit-sbt
     - 100
   * - unit-wbuf_alloc
     - 91
   * - unit-cmd_in
     - 85
   * - unit-wl
     - 53
   * - unit-trim
     - 43
   * - unit-csr
     - 38
   * - sim-selftest
     - 16

Most of the list's cost is in its recovery tests. The twelve longest tests
take 44 of its 117 CPU-minutes, and in most of them the REPLAYs are over half
of the simulated cycles. After a cut, each REPLAY fills every map page of
every extent in use with UNMAPPED at one DDR beat a cycle, 131,072 beats an
extent (see the journal unit's Replay time), so a test with two namespaces
spends about 260,000 cycles in each REPLAY. The CPU seconds are from
``top_results.txt`` of the run above, and the cycles and the REPLAY share
from the test logs.

.. list-table::
   :header-rows: 1

   * - test
     - CPU seconds
     - cycles
     - REPLAYs
     - cycles in REPLAY
   * - powercut_rand_2
     - 346
     - 1,078,748
     - 4
     - 76%
   * - dr16_second_cut
     - 303
     - 1,003,222
     - 5
     - 96%
   * - mj_reclaim_rounds
     - 244
     - 747,056
     - 1
     - 5%
   * - dr20_retire_cut
     - 218
     - 454,595
     - 2
     - 60%
   * - dr20_retire_root
     - 216
     - 719,327
     - 2
     - 39%
   * - powercut_rand_1
     - 214
     - 777,768
     - 3
     - 77%
   * - dr20_retire_io
     - 203
     - 710,549
     - 2
     - 42%
   * - dr12_resize_cut
     - 200
     - 685,174
     - 2
     - 64%
   * - replay_cut
     - 175
     - 578,910
     - 3
     - 88%

Coverage
--------

The top-level harness is built once with Verilator line and user coverage
(``--coverage-line --coverage-user``), and every test of
``dv/tests/cases/top.list`` writes its own coverage file to
``build/sim/dat`` while ``make test`` (or ``make test-top``) runs it.
``make coverage`` then merges the files of the tests that passed, leaving out
those listed in ``dv/tests/cases/top_known.list`` and the tests of
``dv/tests/cases/top_fast.list``, which run without counters, with
``verilator_coverage`` and reports them, so nothing runs twice. It fails when
a test of the list, less the known failures, did not pass, and it runs the
list first when no run has left its results. The harness build keeps a copy
of ``rtl/`` beside it, so that the exclusions and the list of missed points
read the lines that were built.

Line and branch points
~~~~~~~~~~~~~~~~~~~~~~

Verilator puts one point on each arm of every ``if``, ``else if``, ``else``,
``case`` item and ``?:`` (the branch points) and one on each statement block
outside a decision (the line points). A point counts as hit when any instance
of its module hits it. Points in the bound checkers under ``dv/sva/`` are not
counted. The target prints both kinds per unit folder under ``rtl/`` and in
total, and writes every missed point with its source line to
``coverage_missed.txt`` beside the testbench. The 90% of the requirements
applies to the total of both kinds.

Cover points
~~~~~~~~~~~~

The test plan's cover points (Tests, Cover points above) and the events that
matter per unit are ``cover property`` statements in
``dv/sva/bft_cover_check.sv``, one checker per unit, bound into the units by
``dv/sva/bft_cover_bind.sv``. Most sample unit ports or the event pulses that
the units send to ``bft_csr``, and a few sample a unit's own state (the GC
victim states, the die queue decision, the REPLAY walk). The normal testbench
compiles them too, but Verilator drops cover statements without
``--coverage-user``, so they cost nothing there. The target reads each point's
count from the merged coverage file, because ``get_coverage()`` returns 0 in
Verilator, and lists every point with its count. A point is named after its
checker and label, for example ``gc.c_erase_held_journal``.

.. list-table::
   :header-rows: 1
   :widths: 12 70

   * - unit
     - cover points
   * - cmd_in
     - READ outcomes NAND, HIT, ZERO and MEDIA; the DONE statuses of the test
       plan; buffer release; TRIM of 1 and of 65,536 units; a 256-unit WRITE; an overwrite
       whose old entry is BUFRES; a READ parked in the pool while its die queue
       is full; an old-epoch command still translating at a bank flip; a full
       trim table; a FLUSH pad request; pacing holding a WRITE; no free slot;
       backpressure on ``s_cmd`` and ``m_cpl``
   * - cfg
     - config statuses OK, BAD_OP, BAD_ARG, NO_CAPACITY, BAD_STATE and BUSY;
       OK for each operation; the second CHECKPOINT
       completion; a commit, two commits within 2,000 cycles, a bank
       synchronisation waiting for an old-epoch command; a namespace unmap
       queued and finished; backpressure on ``s_cfg`` and a full completion
       FIFO
   * - mapc
     - hit, miss, write-back, AXI error; a request joining an MSHR list; every
       MSHR busy; a request meeting a write-back; a checkpoint COPY of a BUFRES
       entry (previous value read from ``bft_wbuf``); a stalled result
       stream; the CAS outcomes of the formal checker
   * - wbuf
     - a flip CAS that succeeds; a flip CAS that fails because a later write or
       trim replaced the entry; a slot dropped by a trim; a GC slot
   * - alloc
     - PROGRAM_FAIL, pad units, superblock open and close; host, GC and
       map/journal groups; an urgent group; a group short of a bad plane; GC
       and map/journal takes; a flip held back; a pad for FLUSH, for a pacing
       stop, for GC, for an urgent journal unit and for the group timeout; a
       map/journal program failure reissued, and a failed recovery copy
   * - sbt
     - erase, erase failure, superblock freed, bad mark, superblock retired; no
       victim; a cold victim; a victim emptied; a map superblock reclaimed; a
       take held at the pool floor
   * - gc
     - victim (greedy, cost-benefit, priority, named), relocation, relocation
       CAS lost to a host write, LOST, pacing stall, erase; an UNCORRECTABLE
       relocation read; an unreadable summary; an erase held by ordering rule
       6 for the valid count, for live relocations, for reads not yet in their
       die queue, and for journal durability
   * - sched
     - SUSPEND and RESUME beats; host read UNCORRECTABLE, PROGRAM_FAIL,
       ERASE_FAIL, journal operation failure and GC read UNCORRECTABLE
       statuses; an urgent journal operation; host reads refused; backpressure
       on ``m_nand`` and ``s_nstat``. Per die queue: a full queue; SUSPEND of a
       program, of an erase, and of an erase for urgent map/journal work;
       RESUME, at the suspend limit; a READ and a map/journal program inside a
       suspension; urgent work ahead of queued reads; an urgent program past
       its suspend count; a starved write first; an erase fenced behind older
       reads; the GC and map shares taking a turn
   * - jrnl
     - journal unit, checkpoint done, REPLAY done; an urgent journal unit and
       stream; a failed journal operation; a root written; a DIE_RETIRE
       checkpoint; a map superblock released; REPLAY formatted and recovered;
       walk positions skipped as unreadable, as not journal and as out of
       sequence, a unit applied, and the stop at erased positions
   * - trim, wl, csr
     - trim segment and done, namespace unmap (fenced), slot drop, count
       update; wear-leveling move, grown bad block, drain unit and done,
       superblock retired, DIE_RETIRE check OK and refused; interrupt,
       ``pslverr``, BAD_LOAD write, debug SBT read and debug clean
   * - top
     - a commit while writes are in flight; a commit while the pool is below
       GC_TUNE low; reset while writes are in flight; backpressure on every AXI
       channel

Exclusions
~~~~~~~~~~

``dv/tests/cases/coverage_exclusions.txt`` lists what the figures leave out,
one entry a line with its reason: ``line | file | regex | reason`` for line
and branch points whose source line matches the regex, and ``cover | point |
reason`` for cover points. Only points that no run can reach, or that need a
run far past any test (each says so), are listed, never code that the tests
merely miss. It holds the default arms of 16 state cases in
which every named state has its own arm and the state register is reset and
only loaded with named states, and the AXI R and B backpressure points,
because every DDR client takes each R beat and B response as it arrives. Four
more cover points are excluded because the specification rules out the
condition they sample (a map result offered to a consumer that is not ready,
an urgent journal operation on ``jop``, and ``trq`` backpressure), or because
it needs a superblock closed for 134 million cycles (a cold victim). The
reclaim-queue drop needs 33 closed map/journal superblocks waiting at once,
which the tests' pools at their capacity limit never give.

The target fails when the total is below 90%, when a cover point is neither
hit nor excluded, when an excluded point is hit, when an exclusion matches no
point, when a run does not pass or when no figure is produced.

Results
~~~~~~~

The figures below are from the ``make coverage`` stage of a ``.ci/run`` of
this tree: the 76 passing tests of the list, with the two known failures left
out.

.. list-table::
   :header-rows: 1

   * - unit
     - line points hit
     - branch points hit
     - percent
   * - alloc
     - 117 of 117
     - 431 of 450
     - 96.6
   * - cfg
     - 44 of 44
     - 443 of 522
     - 86.0
   * - cmd_in
     - 77 of 77
     - 352 of 356
     - 99.1
   * - common
     - 22 of 22
     - 72 of 74
     - 97.9
   * - csr
     - 17 of 17
     - 127 of 142
     - 90.6
   * - ddr_arb
     - 6 of 6
     - 28 of 31
     - 91.9
   * - gc
     - 72 of 72
     - 378 of 392
     - 97.0
   * - jrnl
     - 111 of 111
     - 1,108 of 1,165
     - 95.5
   * - mapc
     - 110 of 110
     - 540 of 551
     - 98.3
   * - sbt
     - 67 of 67
     - 438 of 463
     - 95.3
   * - sched
     - 77 of 77
     - 199 of 202
     - 98.9
   * - trim
     - 22 of 22
     - 83 of 83
     - 100.0
   * - wbuf
     - 32 of 32
     - 122 of 123
     - 99.4
   * - wl
     - 15 of 15
     - 101 of 104
     - 97.5
   * - total
     - 789 of 789
     - 4,422 of 4,658
     - 95.7

The total is 95.7% (lines 100.0%, branches 94.9%), above the 90% target,
with 16 line and branch points excluded. Of the 175 cover points, 168 were
hit and 7 are excluded with their reasons in
``dv/tests/cases/coverage_exclusions.txt``. The table gives the tests that
reach the points that the earlier runs missed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - cover points
     - reached by
     - stimulus
   * - cfg.c_ok_die_retire, cfg.c_cfg_busy, jrnl.c_retire_checkpoint,
       wl.c_drain_unit, wl.c_drain_done, wl.c_retire_check_ok,
       wl.c_retire_check_refused, gc.c_victim_named
     - wl_retire_errors
     - a second DIE_RETIRE while the first drains answers BUSY
   * - gc.c_erase_held_relocations
     - dr20_retire_victim, cov_wl_move
     - the last live units of a victim die while their relocations are out
   * - sbt.c_sb_retired, wl.c_sb_retired
     - cov_sb_retired
     - a superblock with three factory bad planes per die fails the erase of
       the fourth on every die
   * - sbt.c_erase_fail, sched.c_erase_fail
     - cov_erase_fail, cov_sb_retired
     - ERASE_FAIL injected on the first erase of a data superblock
   * - wl.c_wl_move
     - cov_wl_move
     - WL_CTRL threshold 2 and hot writes in bursts, with idle gaps in which
       GC stops and the named victim is sent
   * - gc.c_lost, gc.c_gc_read_uncorrectable, sched.c_gc_read_uncorrectable,
       gc.c_summary_unreadable
     - cov_gc_uncorrectable
     - relocation and summary READs made uncorrectable, and the lost LBAs
       read back as MEDIA
   * - gc.c_victim_cost_benefit, top.c_commit_during_gc
     - cov_gc_cost_benefit
     - GC_TUNE with the cost-benefit policy, posted again while FREE_SBS is
       below low
   * - sched.c_nstat_backpressure
     - cov_nstat_backpressure
     - 32 dies, four to a channel, so program statuses queue behind the
       allocator's status walk
   * - alloc_mj.c_mj_recovery_copy_fails
     - cov_mj_copy_fail
     - a map/journal group fails, then the first group that holds its
       recovery copies
   * - dieq.c_urgent_suspend_limit
     - cov_urgent_suspend
     - URGENT_SUSPENDS 0, SUSPEND_WAIT 8 and forced journal programs held
       20,000 cycles while reads wait on their die
   * - take.c_take_waits, cmd_in.c_pacing_holds_write
     - cov_pool_floor and the GC tests
     - the pool held at its floor while a stream needs a superblock, and a
       WRITE that is ready for its slot but held by pacing
   * - mapc.c_result_stream_stall, sched.c_journal_op_urgent,
       cmd_in.c_trim_table_full, sbt.c_cold_victim, jrnl.c_reclaim_drop
     - excluded
     - none, see Exclusions above for the reasons

The take and pacing points used to sample the handshakes, where they could
never fire: the opener offers a take only while ``take_ready`` is high, and a
WRITE asks for its slot only while ``pace_allow`` is high. They now sample
the opener waiting in its take state and a WRITE that is ready but for
pacing. Two of the exclusions had a stimulus before the condition was found
to be ruled out. cov_trim_table_full fills the trim table with ten large
TRIMs, which stalls ``s_cmd``, while ``trq`` never waits, and an ``m_cpl``
held off 95% of cycles with READs in flight stalls the map cache, which then
keeps ``mres_valid`` low.

Findings
--------

No test of this tree finds the block and the specification in disagreement.
Faults found earlier by the tests and since fixed are not listed.
