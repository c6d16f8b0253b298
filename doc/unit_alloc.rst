bft_alloc: allocator
====================

The allocator gives every unit a PUA in the open superblock of its stream,
builds program groups for ``bft_sched`` and logs each placed unit's GMI to the
superblock's P2L area in DDR. It places one unit a cycle. When a program
completes it sends a flip per slot to ``bft_wbuf``, or places the units again
after a program failure.

Open superblocks
----------------

.. list-table::
   :header-rows: 1

   * - context
     - fed by
     - class on ``prg``
   * - 0 to 3, host streams
     - ``wa`` with ``wa_gc`` = 0. Host stream s uses the context in entry s of
       the stream map (``smap_wr``), s mod 4 after reset.
     - HOST
   * - 4, GC hot
     - ``wa`` with ``wa_gc`` = 1 and ``wa_stream[0]`` = 0
     - GC
   * - 5, GC cold
     - ``wa`` with ``wa_gc`` = 1 and ``wa_stream[0]`` = 1. Opened with
       ``take_cold``.
     - GC
   * - 6, map/journal
     - ``jal`` and recovery copies
     - MJ
   * - 7, spare
     - nothing yet
     - none

A context opens lazily, when a unit for it is at the head of its input. The
opener sends ``take``, waits for ``got`` (an erased superblock), reads the bad
map on ``badrd``, finds the first good die and writes an SB_OPEN record on
``arec`` (argument = context number). Only then can units be placed. One open
runs at a time and the map/journal context goes first. While the free pool is
empty ``take_ready`` stays low, the unit waits at the head of its queue, and
``wa_ready`` or ``jal_ready`` drops once the queue is full. Nothing is dropped.
Erasing an unclean superblock before ``got`` is the superblock table's work.

Superblocks held out of the data pool
-------------------------------------

The WA budget must count these superblocks:

.. list-table::
   :header-rows: 1

   * - holder
     - superblocks
   * - host streams 0 to 3
     - one each while the stream has data, so at most 4
   * - GC hot and GC cold
     - at most 2 once GC feeds them, none today
   * - map/journal stream
     - 1 once the journal has written a unit
   * - spare
     - none, it is never opened
   * - full superblocks waiting for their last program status
     - up to 8 more for a few program times, closed as soon as their groups
       return

So the steady state holds at most 7 superblocks open, 5 of them without GC.

Striping
--------

Within a superblock we fill page p on every good die in die order before page
p + 1. Die d sits on channel d mod 8, so die order is already channel
interleaved. Each die takes one program group of its good planes times four
units of page p. A plane whose bad-map bit (die * 4 + plane) is set is left
out of the plane mask, and a die with no good plane is skipped. Planes at or
above ``reg_geom_planes`` and dies at or above ``reg_geom_dies`` count as bad.
A superblock is full after the last group of page ``reg_geom_pages`` - 1.

For example, with 8 dies, 4 planes, plane 2 of die 3 bad and die 5 all bad,
page 0 gets groups for dies 0, 1, 2, 3 (mask 1011, 12 units), 4, 6 and 7, and
then page 1 starts again at die 0.

A lookahead finds the next good die after the cursor and the first good die of
the page, two cycles after the cursor moves. A group waits for it only at its
last unit, and a group has at least four units, so the lookahead never costs a
cycle.

Group table
-----------

There are 256 group ids. Each group has 16 unit entries indexed by plane * 4 +
unit, and the same index is used on ``gt_rd``. ``gt_rd_ref`` is the buffer
handle (kind 0) or the DDR unit address of a map/journal unit (kind 1), read
the cycle after the index. A second copy of the table keeps the slot, GMI and
reference for the status walker, and a header per group keeps its context,
die, plane mask, page, superblock and map/journal positions.

Partial groups
--------------

A partial group is padded with units that carry ``reg_pad_handle`` and no slot,
one a cycle, and then issued. Padding starts:

* on ``flush_pad`` for every partial host and GC group. A request also covers
  units that were still on their way from ``bft_wbuf``: it stays armed for
  eight cycles and until the ``wa`` input is empty.
* while ``pace_stop`` is high, for every partial host and GC group.
* when a group has been partial for ``reg_group_timeout`` cycles, counted from
  its first unit (0 turns the timeout off).
* while ``mj_urgent`` is high, for the partial map/journal group, which is also
  marked urgent. A group with a ``jal_urgent`` unit or a recovery copy is
  urgent too.

Each pad unit raises ``alloc_events[PAD_UNIT]`` for one cycle.

P2L log
-------

Every placed unit writes a 32-bit word to the P2L area of its context:

.. code-block:: text

   address = (reg_p2l_base << 12) + context * 16 MiB + index * 4
   index   = {page[11:0], die[5:0], plane[1:0], unit[1:0]}

Each context owns 16 MiB, the largest superblock times four bytes, and all
eight take 128 MiB. The word is ``{0, GMI}`` for host and GC data,
``0xFFFFFFFE`` for a map/journal unit and ``0xFFFFFFFF`` for padding. Words of
bad planes are not written. Eight words make one 256-bit beat, written as a
single-beat burst with byte strobes once the group leaves that beat, so a full
four-plane group costs two beats. The area keeps a superblock's P2L until the
context opens its next superblock.

Summary units are not written at close yet. GC therefore reads the P2L of a
closed superblock only while its context has not reopened, and replay
rebuilds the P2L of open superblocks from the map as the architecture says.
DDR write errors on ``m_ddr_b_err`` are not reported by this unit.

Program status
--------------

Status comes on ``pst`` with op id {PROGRAM, group}. The walker takes one
status at a time, reads the group header and then one unit entry a cycle over
the good planes:

* OK: every data unit sends ``flip`` (slot, PUA) to ``bft_wbuf``. Map/journal
  units mark their positions programmed.
* PROGRAM_FAIL (or any other non-OK status): every data unit goes back to its
  own context, ahead of new units, with its slot, handle and GMI, so it lands
  on the next good die of that stream. Programs on other dies carry on. The
  block (superblock, die * 4 + failing plane) is sent on ``badmark`` and leaves
  the context's bad map, so later groups skip it.
  ``alloc_events[PROGRAM_FAIL]`` pulses once.

The group id is then released. A superblock sends ``close`` and an SB_CLOSE
record only when it is full and every group of it has returned, so nothing
flips into a closed superblock from a program still on the die. Queuing a
failed superblock for priority GC is left to GC, which sees the bad block
through ``badmark``.

Map/journal positions
---------------------

Every ``jal`` unit and every recovery copy takes the next stream position when
it is placed. Map/journal groups leave in placement order, so this is the
order of hand-off to ``bft_sched``. After the ``prg`` transfer of a group,
``jpos`` pulses once per unit, a cycle apart, with the unit's jrnl id, position
and PUA. ``mj_durable_pos`` is the first position not yet programmed, so every
position below it is on NAND.

When a map/journal group fails, a recovery round starts at its first position
f. Every unit placed before the failure is taken in, including a unit placed
in the very cycle the failure is taken, and each is placed again in order with
new positions. ``mj_durable_pos`` stays at f until the last copy and every
position before it are programmed. New ``jal`` units wait until the round
ends. Failures during a round are handled like this:

* a failure of an original before f moves the round start back to it and
  copies everything again from there;
* a failure of an original already in the round needs nothing, since it is
  copied anyway;
* a failure of a group that holds copies restarts the copying from the oldest
  original among those copies, unless the round has not read it yet. The
  group header carries that original, because a group can hold the tail of one
  pass and the head of the next. Copies that were already placed stay, as
  duplicates that replay skips as out of sequence.

For example, if units 104 to 115 fail while 196 is being placed, the round
copies 104 to 196 to positions 197 to 289. If the group holding positions
192 to 203 then fails, it holds copies of 104 to 110, so the copying starts
again at 104 and the prefix stays at 104.

Positions sit in a ring of 512 entries, which holds the done bits, the
content of each position and its announcement. The first pass of a round reads
its originals from the ring and also writes them to a 256-entry source table
indexed by distance from f. Later passes read the source table, so a round
that keeps failing never pins the ring. A restart that is needed while the
first pass still runs waits for that pass to end. New ``jal`` units are taken
while fewer than 128 positions are open, so a round has at most 129
originals. Copies are placed while fewer than 500 positions are open from the
first unfinished one, and every group returns its status, so copies always
move on and a round retries until every copy has programmed.

Ports of note
-------------

.. list-table::
   :header-rows: 1

   * - port
     - notes
   * - ``prg``
     - die, plane mask, block (the superblock), page, group, class, urgent.
       A map/journal group waits for room in the four-entry ``jpos`` queue.
   * - ``take_cold``
     - high only for the GC cold context
   * - ``close``
     - one-cycle pulse after the SB_CLOSE record is queued
   * - ``arec``
     - SB_OPEN {type 2, context, superblock} and SB_CLOSE {type 3,
       superblock}, closes ahead of opens
   * - ``m_ddr_ar``, ``m_ddr_r``
     - unused, ``ar_valid`` low and ``r_ready`` high
   * - ``alloc_events``
     - PROGRAM_FAIL, PAD_UNIT, SB_OPEN and SB_CLOSE pulses

Every ready is low while ``rst_n`` is low and the first cycle after reset
accepts.

Checks
------

``dv/sva/bft_alloc_check.sv`` asserts that a slot arrives on ``wa`` only when
the allocator does not hold it, that every flip is for a held slot, that a
group id is not issued twice before its status, that every status is for an
issued group, that the plane mask is never empty, that only one ``take`` is
outstanding and that ``mj_durable_pos`` never moves back. It also records the
id and program status of every map/journal position and asserts that
``mj_durable_pos`` never passes a position unless it programmed or a later
position below the prefix holds a programmed copy of the same unit. ``bft_hs_check``
covers ``prg``, ``flip``, ``take``, ``badmark``, ``arec``, ``m_ddr_aw`` and
``m_ddr_w``.

Unit test
---------

``dv/unit/wbuf_alloc`` runs ``bft_wbuf`` and ``bft_alloc`` together, wired as
in ``bft_top``, with C++ models of the map cache, the trim engine, the
superblock table, the scheduler, the journal and DDR. The map-cache model
keeps its own map and decides each CAS, and the test's expected values come
from these models. At the end of each test the valid count of every
superblock, built from the ``wcnt`` stream, the trim decrements and the random
initial map, must equal the references in the model's final map. Run it with
``make unit-wbuf_alloc``. It builds with ``--assert`` and random initial state.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - update_chain
     - 40 GMIs, long program times: overwrites in the buffer, ``pv_rd``,
       ``whrd`` and the inherited previous value
   * - flip_cas_counts
     - successful and failed flips, trims, count audit
   * - trim_drop
     - most writes trimmed, drops arriving up to 40 cycles after their result
   * - stripe_badmap
     - 6 dies, 3 planes, 15 % bad planes and dead dies, die order, group count
       per superblock, close and reopen
   * - pad_flush, pad_timeout, pad_pace_stop
     - three units then a pad request: issue time, 13 pads, pad events
   * - program_fail
     - 8 % of groups fail with other dies in flight, badmark, re-placement
   * - mj_durable
     - 600 journal units, forced and random failures, position order and
       the durable prefix
   * - mj_storm
     - every map/journal group from the 3rd to the 20th fails, so copies of
       one round fail many times over; the round must retry to the end
   * - pool_empty
     - no free superblock for 3,000 cycles, then a pool
   * - backpressure
     - every ready and valid of the models high only 35 % of the time
   * - reset_mid_traffic
     - reset under traffic, then a slot request and a journal unit in the
       first cycle after reset
   * - random_1, random_2
     - everything together on two seeds

All 15 pass with random initial state on Verilator seeds 1 to 4 and 7.
