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
       pad handle, factory bad blocks, REPLAY, NS_CREATE, STREAM_MAP, config
       completion FIFO, debug window
     - config completion status, IO_ENABLE, register read-back
   * - channel controllers (8)
     - parse the ``m_nand`` beats, move data by reference between NAND, the
       buffer manager and DDR, return statuses with random ``s_nstat``
       backpressure
     - beat format and last flags, one operation per die except READs during
       a SUSPEND, in-order programming within a block, no program or erase
       of a bad block, no erase of a superblock with programs in flight, no
       erase that takes the only copy of an LBA's latest data, program
       sources that hold data
   * - NAND
     - sparse pages per (die, plane, block) holding a host token or a 4 KiB
       image per unit; tR 2,000, tPROG 8,000, tBERS 20,000 cycles and a
       64-cycle transfer per unit, all settable; program, erase and
       uncorrectable-read faults by rate or by hook; suspend and resume;
       unacknowledged programs become unreadable on a power cut
     -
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

Checks at quiescent points
~~~~~~~~~~~~~~~~~~~~~~~~~~

The audit runs when no command is in flight and every write handle has been
released. It writes START to DBG_CLEAN and waits for DONE, so the DDR copy of
the L2P is whole, then reads the L2P straight from the DDR model and every
superblock entry through DBG_SBT. It checks that

* every mapped entry points inside the data area to a NAND unit that holds its
  LBA's latest token, and no entry is BUFRES or LOST,
* every LBA with data is mapped,
* no unit is referenced by two entries,
* every superblock's valid count equals the entries that reference it,
* each namespace extent lies at one GMI extent (learned from the data).

Erases are checked as they happen in the NAND model (see the table above).

Durability check
~~~~~~~~~~~~~~~~

Until REPLAY rebuilds the map, durability is checked after a FLUSH completes
by decoding the journal from the NAND model as the NAND-resident formats
define it. Every unit of the current power cycle whose first word is the
journal magic is parsed, the units are ordered by sequence number from 0, a
second copy of a sequence must carry the same records, and the contiguous
prefix is applied (map set and trim records) to an empty map. Every LBA must
then map to a unit holding its flushed token or a later one, or be unmapped
where the flushed or a later version is ZERO. Record numbers must run on
from unit to unit.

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
   make measure        # the figures below
   make sim-selftest   # the device models and the journal decoder alone
   build/sim/bressay_sim --list
   build/sim/bressay_sim --test reset --seed 21 --trace   # needs SIM_TRACE=1
   build/sim/bressay_sim --geom small --workload randwrite --fills 2 --seed 11 --report wa

``test-top`` prints ``RESULT top/<name> PASS`` or ``RESULT top/<name> FAIL
<reason>`` per test and the totals, and keeps each log in
``build/sim/logs``. A failing test listed in
``dv/tests/cases/top_known.list`` does not fail the target. Every run has a
cycle watchdog (``--max-cycles``, 1,500,000 by default) that fails the test
with a report of what is still in flight. ``--reconfig-every`` and
``--powercuts`` are refused with a message and a non-zero exit until config
commits beyond NS_CREATE and STREAM_MAP, and replay of a journal, are built.

Measured results
----------------

All figures below come from ``make measure`` on the small geometry with the
default NAND times, no backpressure and the DDR read latency given. The test
counts come from ``make test-top``.

.. list-table::
   :header-rows: 1
   :widths: 44 14 14 14

   * - figure
     - measured
     - target
     - make target
   * - cycles from ``s_cmd`` acceptance to the ``m_nand`` READ header, map-cache
       hit on an idle die (worst and median of 15)
     - 19 and 19
     - at most 24
     - measure
   * - cycles per translated READ command, 90% of LBAs in 512 hot segments,
       220-cycle DDR, QD 256 (reads of unwritten LBAs, so no NAND limit)
     - 1.95
     - at most 4
     - measure
   * - map-cache hit ratio in that run (MAP_HITS and MAP_MISSES)
     - 89.5%
     - about 90%
     - measure
   * - cycles per command, sequential 4 KiB READs in one granule at QD 64
     - 1.00
     - at most 4
     - measure
   * - FLUSH latency after 64 random 4 KiB WRITEs (median and worst of 6)
     - 18,403 and 18,502 cycles
     - none
     - measure
   * - FLUSH latency with nothing buffered
     - 7 cycles
     - none
     - measure
   * - journal bytes per host unit, random 4 KiB WRITEs with a FLUSH every 256
       commands (1,536 units)
     - 21.3
     - none
     - measure
   * - journal records per host unit, and journal units issued per 1,000 host
       units (JRNL_RECORDS, JRNL_UNITS)
     - 1.00 and 5.2
     - none
     - measure
   * - NAND units programmed per host unit in that run, padding and journal
       included, no GC
     - 1.16
     - none
     - measure
   * - WA of the C++ GC model, ``--workload randwrite --fills 2 --seed 11`` on
       the small geometry, namespace 202,752 units (7.68 of 9.9 of raw),
       reserve 4, greedy (whole run, and after the first fill)
     - 1.211 and 1.422
     - reference for the WA target
     - measure
   * - WA of the block, same run
     - not measurable
     - at most 1.10 times the model's
     - measure
   * - top-level tests
     - 30 of 31 pass
     - all
     - test-top
   * - model self-test (devices, reference model, GC model, journal decoder)
     - 5 of 5 pass
     - all
     - sim-selftest

The block's WA cannot be measured because GC is not built (GC_TUNE completes
UNSUPPORTED), and a run past the free pool stalls (see pool_exhausted). The
simulation runs at about 10,000 cycles a second on this machine, and
``make test-top`` takes about 7 minutes of wall time with 6 jobs.

Planned tests
-------------

These tests wait for GC, the replay rebuild and the remaining config
operations. Each follows a design-review case whose rule the specification
already carries.

.. list-table::
   :header-rows: 1

   * - review case
     - planned test
     - expected outcome
   * - DR-16
     - power cut after REPLAY, a FLUSHed write in the new journal superblock,
       then a second cut before the next checkpoint root; also two cuts right
       after a format
     - the second REPLAY finds the root written before the first REPLAY
       completed and returns the flushed token; no second format
   * - DR-17
     - small geometry with free superblocks at reserve + 1, two streams each
       admitted a 256-unit WRITE, no FLUSH
     - pacing admits only units with reserved PUAs, every write completes and
       the audit passes
   * - DR-18
     - PROGRAM_FAIL in a superblock whose last host group is still queued on a
       busy die, GC picks the superblock
     - the superblock is not erased until the group programs and flips, and
       every flushed token reads back
   * - DR-19
     - DIE_RETIRE moves the next journal position off the retired die, FLUSH,
       power cut, REPLAY
     - the walk skips the erased position, reads the config record and every
       flushed write
   * - DR-20
     - checkpoint a cold range whose map pages land on die 37, DIE_RETIRE
       die=37, power cycle with the die unreadable
     - REPLAY reads every map page and root from other dies and loses nothing
   * - DR-21
     - NS_RESIZE shrink inside one extent, power cut before the unmap
       finishes, REPLAY, grow back
     - reads of the regrown range return ZERO

Findings
--------

Each row is a case where the block and the specification disagree, or a
target that cannot be measured yet, on the RTL of the last run. The RTL was
not changed by verification. Three earlier faults found by these tests are
fixed and no longer listed: the write path stalling when the host stream
opened its second superblock, a PROGRAM whose plane mask skips a bad plane
carrying that plane's unfilled group slots as data (bad_blocks), and journal
TRIM records covering from the row start to entry 63 (seen by the
durability check in backpressure, overlap, trim_mix and reset).

.. list-table::
   :header-rows: 1
   :widths: 12 30 29 29

   * - test
     - stimulus
     - expected
     - seen
   * - pool_exhausted
     - 16 blocks per plane, four host streams open, random 4 KiB WRITEs of
       twice the namespace with no FLUSH
     - every WRITE completes and the audit passes (the design review's
       free-pool case)
     - host writes stall after 24,619 of 32,768 units, because GC is not
       built; expected until GC lands
   * - WA run (measure)
     - ``--geom small --workload randwrite --fills 2 --seed 11 --report wa``
     - block WA at most 1.10 times the model's 1.211
     - not measurable, GC_TUNE completes UNSUPPORTED
   * - --reconfig-every, --powercuts
     - the second command line of the requirements
     - the reconfiguration and power-cut runs
     - refused with a message and exit code 3: NS_RESIZE, NS_DELETE,
       GC_TUNE and DIE_RETIRE answer UNSUPPORTED and REPLAY only formats
