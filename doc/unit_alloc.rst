bft_alloc: allocator
====================

The allocator gives every unit a PUA in the open superblock of its stream,
builds program groups for ``bft_sched`` and logs each placed unit's GMI to the
superblock's P2L area in DDR. It places one unit a cycle. The last positions
of every data superblock get its summary, the P2L area written to NAND. When a
program completes it sends a flip per slot to ``bft_wbuf``, or places the
units again after a program failure.

The unit is split by function, one module per file:

.. list-table::
   :header-rows: 1

   * - module
     - function
   * - ``bft_alloc``
     - top level, the flip count, the events and the fatal flag
   * - ``bft_alloc_in``
     - input queues, the retry queue and the stream map
   * - ``bft_alloc_ctx``
     - the eight contexts (cursor, lookahead results, summary phases and the
       data positions left) and the pick of the unit placed in each cycle
   * - ``bft_alloc_look``
     - lookahead of the next good die and the first good die of a page
   * - ``bft_alloc_place``
     - the second placement stage, the group table, the unit table and the
       group headers
   * - ``bft_alloc_start``
     - open requests, the map/journal successor, the bad-mark port and the
       padding of data superblocks at a retired-die change
   * - ``bft_alloc_open``
     - the opener
   * - ``bft_alloc_pad``
     - flush and pad control
   * - ``bft_alloc_issue``
     - group ids and the two issue queues
   * - ``bft_alloc_trk``
     - the trackers, summary rewrite requests and the close
   * - ``bft_alloc_p2l``
     - the P2L log
   * - ``bft_alloc_walk``
     - the status walker and its parked groups
   * - ``bft_alloc_mj``
     - map/journal positions
   * - ``bft_alloc_room``
     - the host deficit for pacing
   * - ``bft_alloc_geom``
     - the registered geometry and the values derived from it

The pick, the cursor of the picked context and the cursor update sit in one
module, because the pick settles late in the cycle and drives every context
field. ``bft_alloc_place`` only registers the picked unit and writes the
tables in the next cycle. For the same reason, what the placement needs from
a context's page and summary count (last page, superblock full, short
summary, data positions left with and without the unit) is computed for all
eight contexts from their registers, and the pick only selects it.

Geometry
--------

``bft_alloc_geom`` registers ``reg_geom_dies``, ``reg_geom_planes`` and
``reg_geom_pages``, and a cycle later the values that the other modules use:
the page count, the last page, half the page count, the last die and the masks
of the dies and planes inside the geometry. These are the only loads of the
geometry inputs in the allocator, so no path starts at a geometry port. Both
stages load in every cycle, reset included, and follow a register write after
two cycles. Firmware writes the geometry before it sends REPLAY, many cycles
ahead of the first open, so the two cycles are never seen at the ports.

Open superblocks
----------------

.. list-table::
   :header-rows: 1

   * - context
     - fed by
     - class on ``prg``
   * - 0 to 3, host streams
     - ``wa``. Host stream s uses the context in entry s of
       the stream map (``smap_wr``), s mod 4 after reset.
     - HOST
   * - 4, GC hot
     - ``wa_gc`` with ``wa_gc_cold`` = 0
     - GC
   * - 5, GC cold
     - ``wa_gc`` with ``wa_gc_cold`` = 1. Opened with
       ``take_cold``.
     - GC
   * - 6, map/journal
     - ``jal`` and recovery copies
     - none, its groups go on ``mjp``
   * - 7, spare
     - nothing yet
     - none

A context opens lazily, when a unit for it is at the head of its input. The
opener sends ``take`` with ``take_class`` (HOST for contexts 0 to 3, GC for 4
and 5, MJ for 6), waits for ``got`` (an erased superblock), reads the bad map
on ``badrd``, counts the good planes 16 map bits a cycle, builds the number of
units by shift and add over the page count, finds the first good die and
writes an SB_OPEN record on ``arec`` (argument = context number). Only then
can units be placed. An open takes about 35 cycles beyond ``got``. One open
runs at a time. The map/journal context goes first, then GC hot, GC cold and
the lowest host context. A host or GC take is offered only in a cycle where
``take_ready`` is high. When the pool refuses it at its floor, the opener drops
the open (``abort_valid``), the context goes back to closed and the pick starts
again, so a waiting host take never holds the opener while the map/journal or
a GC stream needs a superblock. Only the map/journal take waits in the
handshake. Meanwhile the unit waits at the head of its queue, and
``wa_ready``, ``wa_gc_ready`` or ``jal_ready`` drops once that queue is full.
Nothing is dropped.

Host units come on ``wa`` and relocated units on ``wa_gc``, each into its own
four-entry queue, and the placement stage takes the head of either queue
whose context is ready. So a host unit that waits for its superblock never
holds up a GC unit for an open GC context, and the reverse.
Erasing an unclean superblock before ``got`` is the superblock table's work.

Host deficit
------------

``bft_alloc_room`` tells pacing how many superblocks the host streams still
have to take for units already admitted, so that ``bft_gc`` never lets in a
unit that would wait for a superblock GC has to free first. Each host context
counts its pending units: +1 on ``hadm_valid`` (the ``wsinit`` pulse of
``bft_cmd_in``, mapped through the stream map) and on a replacement unit of a
failed group, -1 when such a unit is placed. Its room is the data positions
left in its open superblock (zero while closed, opening or in its summary).
We compare pending + 24 with the room. The 24 cover the units admitted before
a count is seen and one failed group of 16 to reprogram. What does not fit is
turned into whole superblocks against multiples of the data capacity of the
latest open (less 16), at most 7 a context, so no divider is needed.

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - ``host_need``
     - sum of the superblocks owed over the four host contexts, three
       cycles behind the counts
   * - ``host_fit``
     - every host context used since reset has room for pending + 25
       units, so the next unit needs no superblock whichever stream it
       takes
   * - ``host_empty``
     - per host context, no admitted unit is pending, so padding its open
       superblock takes room from no admitted unit
   * - ``host_owe``
     - number of host contexts with no unit pending whose next unit would
       owe a superblock (room below 24), contexts unused since reset
       included. Staged with ``host_need``, so a unit that reaches such a
       context moves it from one count to the other in the same cycle

A STREAM_MAP commit can move a stream while its units wait, so a context may
be counted for a unit that lands in another. The counts are cleared whenever
no host unit is pending at all, which bounds that error.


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
     - at most 2 once GC feeds them
   * - map/journal stream
     - 1 once the journal has written a unit, 2 from half way through it:
       the open superblock and its successor (see `Map/journal successor`_)
   * - spare
     - none, it is never opened
   * - full superblocks waiting for their last program status
     - up to 8 more for a few program times, closed as soon as their groups
       return and their FLIPs are counted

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
the cycle after the index. The table also keeps a pad flag per unit, which
the allocator reads itself (see `Partial groups`_). A second copy of the table keeps the slot, GMI and
reference for the status walker, and a header per group keeps its context,
die, plane mask, page, superblock and map/journal positions.

A full group waits for ``bft_sched`` in one of two eight-entry issue queues.
Host and GC groups leave on ``prg`` and map/journal groups on ``mjp``, and a
unit is placed only while the queue of its group has at least two free
entries. Under a read-heavy load a host group can wait at the head of its
``bft_sched`` slice for several program times while its die queue is full.
With one queue, the journal unit that a commit waited on sat behind such
groups for about 40,000 cycles, so the map/journal stream has a queue and a
port of its own.

Partial groups
--------------

A partial group is padded with units that carry ``reg_pad_handle`` and no slot,
one a cycle, and then issued. Padding starts:

* on ``flush_pad`` for every partial host group. A request also covers
  units that were still on their way from ``bft_wbuf``: it stays armed for
  eight cycles and until the ``wa`` and ``wa_gc`` inputs are empty.
* while ``pace_stop`` is high and every admitted host unit has been placed
  (no pending unit in ``bft_alloc_room``), for every partial host group.
  ``pace_stop`` says that pacing has held the host back for 512 cycles, so a
  unit that waits in a partial group cannot keep the counts of the victims
  whose relocations would earn the host its credits.
* while ``gc_pad`` is high, for every partial GC group, and for no other
  reason. ``bft_gc`` raises it once no relocation is on its way and a victim
  waits for the flips of its last relocations. A GC group padded on a FLUSH, a
  timeout or a host stop would spend more space than the victim frees, since
  relocation reads take far longer than the usual timeout. No FLUSH needs a
  GC unit, because GC slots belong to no flush generation and the journal
  prefix lies on the map/journal stream. A GC group always fills without
  padding while relocations come, because GC_BUF_COUNT is at least 32. Each
  GC stream holds at most 15 units in its partial group, so 31 handles leave
  one stream enough to fill a 16-unit group.
* when a host or map/journal group has been partial for
  ``reg_group_timeout`` cycles, counted from
  its first unit (0 turns the timeout off). A host group is padded on the
  timeout only in cycles in which ``host_empty`` (taken a cycle late) shows
  no admitted unit waiting for its context. Pacing let those units in
  against the room of the open superblock, and with a timeout of a few
  cycles every unit would otherwise get a group of its own, so its pads
  would use up that room and the units would owe superblocks that no floor
  holds. An expired timer stays at zero, so the pad starts as soon as the
  waiting units are placed. The placement decision settles
  late in the cycle, so the timer takes its load value one cycle after the
  first unit, and until then the loaded value stands in for it. The timers
  and the loaded value each keep a zero flag in a flop, so the pad choice
  needs no compare. The count is the same as with a load in the cycle of the
  unit.
* while ``mj_urgent`` is high, for the partial map/journal group, which is also
  marked urgent. ``bft_top`` drives this input from ``mj_pad`` of
  ``bft_jrnl``, which is high only until the forced unit has its position, so
  checkpoint pages that follow it fill their groups. A group with a ``jal_urgent`` unit or a recovery copy is
  urgent too.
* for the partial map/journal group once a recovery round has placed its last
  copy, because new ``jal`` units wait for the round to end and nothing else
  can fill the group, and for the group that a map/journal superblock with no
  good block left ends with (see `Summary units`_). Waiting for the timeout
  instead would hold the durable prefix, and every FLUSH with it, for
  ``GROUP_TIMEOUT`` cycles each time.

A pad unit raises ``alloc_events[PAD_UNIT]`` for one cycle when it is
programmed, not when it is placed. ``bft_sched`` raises ``gt_rd_valid`` with
the index of every unit that it reads for a DATA beat, one a cycle, and the
allocator pulses the event for a unit whose pad flag is set, two cycles
after the index. A fence can send a group without some of its planes or drop
it, and their pad units are never read, so they are not counted.

P2L log
-------

Every placed unit writes a 32-bit word to the P2L area in use by its context:

.. code-block:: text

   address = (reg_p2l_base << 12) + (2 * context + copy) * 16 MiB + index * 4
   index   = {page[11:0], die[5:0], plane[1:0], unit[1:0]}

Each context owns two areas of 16 MiB, the largest superblock times four
bytes, and uses them in turn: copy 0 for its first superblock after reset,
copy 1 for the next, and so on. The 16 areas take 256 MiB of the 288 MiB P2L
region. Page k of the superblock fills 4 KiB unit k of the area.

.. list-table::
   :header-rows: 1

   * - unit
     - P2L word
   * - host or GC data
     - ``{0, GMI}``
   * - map/journal unit
     - ``0xFFFFFFFE``
   * - padding
     - ``0xFFFFFFFF``
   * - summary unit
     - ``0xFFFFFFFD``

Words of bad planes are not written. Eight words make one 256-bit beat,
written as a single-beat burst with byte strobes once the group leaves that
beat, so a full four-plane group costs two beats. Up to 64 writes may wait for
their response, enough for a 220-cycle DDR latency, and the logger counts the
writes of each context that have no response yet.

A DDR write response with ``m_ddr_b_err`` sets ``alloc_fatal``, which stays
high until reset. ``bft_top`` merges it into the fatal status that
``bft_csr`` reports with its interrupt, as for the map cache and the journal,
and ``bft_cmd_in`` then refuses new commands.

Summary units
-------------

A data superblock (contexts 0 to 5) carries one summary unit per page in its
last good positions, unit 0 first. Summary unit k is programmed from unit k
of the P2L area (kind 1 on ``gt_rd``, reference ``reg_p2l_base + (2 * context
+ copy) * 4096 + k`` in 4 KiB units). The map/journal context has no summary.

At open the opener computes the data positions, ``4 * good planes * pages -
pages``. Each placed data, retry or pad unit takes one. A failed block takes
its later positions out: when ``bad`` removes plane p of die d while the
cursor stands at page c and die e, the count drops by ``4 * (pages - 1 - c)``,
plus 4 if d > e. The context places nothing in that cycle, so the cursor is at
rest. When the count reaches zero the summary runs in three phases:

#. MARK walks the remaining positions and writes ``0xFFFFFFFD`` to their P2L
   words, without group table entries, groups or trackers. The first marked
   position is saved.
#. WAIT lasts until every P2L write of the context has its response.
#. PLACE goes back to the saved position and walks the same positions again,
   placing summary unit k at the k-th one. These units write no P2L word, so
   every write of the superblock is in DDR before any summary unit is placed.

Once the summary has started, the context takes no data, retry or pad units.
Data units that come back from a failed group wait and go to the stream's next
superblock. The good map of the context is frozen from MARK on, so both passes
walk the same positions. A block that fails after that stays in the map, and
the summary unit placed on it meets the fence of ``bft_sched`` and comes back
as an abort, which asks for the rewrite.

A superblock can lose its last good block while a context still fills it (two
dies of one plane, say, where both blocks fail one after the other). Its good
map is then empty, and the next lookahead would give the cursor a page with an
empty plane mask. So a flop per context records an empty map a cycle after the
failure that empties it, which is before any lookahead answer for the new map
can arrive. From then on the context treats its current page as the last one
and asks for no new group id. The group being built keeps its mask and is
completed and issued as usual, with data or pads. Its units on the failed
block are stripped by the fence of ``bft_sched`` and come back as an abort, so
the status walker places them again (see `Program status`_). In the data phase
the cursor then stays where it is, and a context with an empty map and no
group started is halted. It places nothing more, goes to closed, and the
tracker of its superblock is marked full with a bad summary, without a
placement. Once every group is back, a data superblock asks for its summary to
be written again on the map/journal stream (see `Summary rewrite`_). The
map/journal context pads the group it ends with at once, and its close carries
``close_dead``. A successor already parked takes over as at the last page, and
otherwise the next superblock opens lazily with no NEXT_MAP_SB to name it
(see `Map/journal successor`_). A summary that has already marked its first position walks to the end
of the current group, places its units there and closes with a short summary.
The cursor never moves to a position without a plane, so no group leaves with
an empty mask. The empty-map and halt flags are flops, so the pick only sees a
flop. The halt is taken from the flags of the cycle before, so a unit placed
in that cycle pauses the context for one cycle, and the close waits until no
group has started.

``close`` carries ``close_sum_ok`` and ``close_sum_pua``, the PUA of summary
unit 0. The SB_CLOSE record carries the same address in bits 41:10, or
UNMAPPED when ``close_sum_ok`` is low, so REPLAY can give the superblock its
summary back. A context opens a superblock on the area it used two
superblocks ago only once that superblock has closed, so an area is reused
only after its summary is on NAND or has been given up.

Summary rewrite
---------------

A summary is bad if a group holding summary units failed, fewer than
``pages`` summary units were placed, or the superblock was halted with no good
block left. Its P2L area is still whole in DDR, so
we ask ``bft_jrnl`` to write it again on the map/journal stream. Once every
group of the superblock is back and its FLIPs are counted (the point where it
would otherwise close), the tracker sends ``srw`` with the superblock and
``reg_p2l_base + (2 * context + copy) * 4096``, the DDR unit address of P2L
unit 0 of its area. The close then waits for ``srw_done``, and carries
``close_sum_ok`` = ``srw_done_ok`` and ``close_sum_pua`` = ``srw_done_pua``.
Flip counts, group returns and the record order are as for any close.

Each tracker sends at most one request. Several superblocks can wait at once,
one per tracker, and the answers come in request order, so a 16-entry queue
of tracker numbers matches each answer with its superblock. ``srw_done`` has
no ready and is taken in any cycle out of reset.

Nothing writes the area between the request and the close. The context
writes P2L words only to the area of its open superblock, and its other area
belongs to a superblock that cannot reopen before this close. The rewrite
holds the area, so a context whose next superblock fills before the answer
waits to open the one after it.

The journal answers ``srw_done_ok`` low for a summary that it did not write.
The superblock then closes with ``close_sum_ok`` low and no summary address,
and GC collects it by a map scan.

For example, on the small geometry (8 dies, 4 planes, 16 pages, no bad block)
a superblock has 2,048 positions, 2,032 data positions and 16 summary units,
which take the four units of planes 0 to 3 of die 7 on page 15. The summary
costs 16 of 2,048 units, 0.78 %. The unit test measured 80 summary units in
9,496 programmed units (0.84 %, padding included) on that geometry
(``make unit-wbuf_alloc``, test ``summary_small_geometry``).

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
  ``alloc_events[PROGRAM_FAIL]`` pulses once. For a host or GC group,
  ``gprio`` pulses with the superblock, which queues it for priority GC.
* A summary unit of a failed group is not placed again. Its superblock asks
  for a rewrite before it closes (see `Summary rewrite`_).
* ABORT, which ``bft_sched`` returns for a group that met a fenced block,
  whether it dropped the group or programmed it without the fenced planes:
  the group is walked like a failed one, so its data units are retried, a
  map/journal group opens its recovery round and a summary unit asks for its
  rewrite. There is no bad mark, no ``gprio`` and no PROGRAM_FAIL event,
  because the block was marked by the failure that set the fence. The units
  that a stripped group wrote on the good planes are never flipped, so GC
  finds them stale, and the map/journal positions it wrote are copied again
  by the round and skipped by replay as out of sequence.

Every PROGRAM_FAIL is marked. The fences of ``bft_sched`` keep each failed
plane of a block off the NAND until the block is erased, whichever groups were
built on it before the mark, so no PROGRAM_FAIL can name a plane that failed
before, and each failed block gets one BAD_BLOCK record and counts once in
GROWN_BAD. The fences rely on each context keeping to its class on ``prg`` and
leaving its issue queue in order.

The retry queue holds 32 units, two whole groups. The walker never waits for
room in it, because a context that has started its summary keeps the units
of its failed groups until the stream's next superblock opens, and that open
can need an erase status that comes back on a channel behind program
statuses. A walker that stopped would take no more statuses, the erase status
would never arrive and the stream would hang. So a failed host or GC group
is walked in full only if the queue has room for 16 more units, checked when
the header is read. Only the walker fills the queue, so that room holds to
the end of the group. A failed group that finds less room is parked:

#. The first walk does everything but the retry. It marks the block (unless
   the group was aborted), sends ``gprio`` and any summary failure, counts the units for pacing and
   releases the tracker, so the superblock can close. The group id is kept,
   and with it the unit entries, and the id goes into a parked queue.
#. Once the retry queue has room for 16 units, the walker takes the oldest
   parked group ahead of new statuses. It reads the header and the unit
   entries again, pushes the data units to the retry queue and releases the
   group id.

The parked queue has 256 entries, one per group id, so it never fills.
Statuses of groups that programmed and map/journal failures go on while
groups are parked.

After a full walk the group id is released. A superblock sends ``close`` and an SB_CLOSE
record only when it is full, every group of it has returned and
``wcnt_flips`` from ``bft_wbuf`` has passed the count of flips the walker had
queued at the last release, so nothing flips into a closed superblock from a
program still on the die and ``bft_sbt`` sees every FLIP into the superblock
before its close.

Retired dies
------------

The opener leaves the planes of every die in ``retired_mask`` out of the
layout. Once the open has committed it marks those planes bad on ``badmark``,
lowest die and plane first, and pulses ``retire_mark`` with each accepted mark.
A failed block of the walker goes ahead of these marks, but an opener mark that
is already offered keeps the port until it is taken. When the mask changes,
every host or GC context that is not closed is padded to its close, and
``open_clear`` stays low until those contexts have finished and the table has
seen the close of every data superblock that was busy at the change. A mask
that is not zero at reset counts as a change.

Pacing let the pending host units in against the room of their open
superblocks, so a host context is padded only in cycles in which
``host_empty`` shows no admitted unit waiting for it. Units that arrive
meanwhile are placed there first and fill the superblock, as they would
without the change. The flag is two cycles behind an admission, so the pad
can place at most three units after it, which the 24-unit margin of the
host deficit covers. If we padded under pending units instead, they would
owe superblocks that no floor holds for them: at the capacity limit the GC
floor (``host_need`` + 1) then rises to the whole pool, GC can no longer take
a superblock for its relocations, and the host waits for GC for good. A
host context that keeps receiving units therefore closes full rather than
padded, and the drain waits for that close.

A GC context is padded for the change only while ``gc_quiet`` from
``bft_gc`` shows that no relocation has been on its way to that stream for
256 cycles. Relocations that found their stream padded would need another
superblock at once, while their victim has freed nothing yet. A GC stream
that keeps receiving relocations closes full instead.

The map/journal context is not padded, because it holds the journal and the
checkpoint pages that the drain itself writes. Instead its open superblock
drops the planes of every retired die from its good map, exactly as a failed
block leaves it, and the lookahead starts again. Later groups skip the die,
and the stream positions are unaffected because they count placed units, not
physical slots. The cursor may already sit on a retired die. If a group there
has started, it is padded to its end, and no ``jal`` unit or recovery copy is
placed until the cursor has left the die. If nothing is placed there yet, the
cursor steps to the next good die, or to the first good die of the next page.
On the last page with no good die left, the group is padded instead, so that
the superblock still closes with a real group.

Each such removal also marks the dropped planes bad for that superblock on
``badmark``, lowest die and plane first and with ``retire_mark``, after any
opener mark. A parked successor or an open that read its bad map before the
change is caught the same way once it becomes the open context. Placement on
the context waits while a removal is pending, and the next removal waits until
the marks of the previous one are out. ``open_clear`` stays low while the open
map/journal superblock still holds a retired plane or its cursor is on a
retired die, so the full checkpoint round of the drain starts only after every
later map/journal unit is placed off the die. The pads programmed there before
that point hold no data.

The map/journal context takes the mask through a register, because the mask
would otherwise start the placement decision late in the cycle. A unit placed
in the cycle of a change is handled as one placed just before it, and
``open_clear`` is already low in that cycle, since it compares the mask at the
port.

Map/journal positions
---------------------

Every ``jal`` unit and every recovery copy takes the next stream position when
it is placed. Map/journal groups leave in placement order, so this is the
order of hand-off to ``bft_sched``. After the ``mjp`` transfer of a group,
``jpos`` pulses once per unit, a cycle apart, with the unit's jrnl id, position
and PUA. ``mj_durable_pos`` is the first position not yet programmed, so every
position below it is on NAND.

When a map/journal group fails, a recovery round starts at its first position
f. Every unit placed before the failure is taken in, including a unit placed
in the very cycle the failure is taken, and each is placed again in order with
new positions. ``mj_durable_pos`` stays at f until the last copy and every
position before it are programmed. New ``jal`` units wait until the round
ends, so the group that takes the round's last copy is padded at once (see
`Partial groups`_). Failures during a round are handled like this:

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

Map/journal successor
---------------------

REPLAY walks the map/journal stream superblock by superblock, and it can only
leave superblock X for the one that the stream opened next if a NEXT_MAP_SB
record inside X names it. So once the map/journal context's cursor reaches
page ``reg_geom_pages / 2`` of X (rounded down), and X's P2L area pair allows
it, the opener takes the successor Y with class MJ, appends SB_OPEN(Y) and
NEXT_MAP_SB(Y), and gives Y a tracker. The context itself stays on X, and Y
is parked. ``bft_jrnl`` closes the unit that holds NEXT_MAP_SB as soon as the
record is in, so that unit is handed over and placed while about half of X is
still free. When X is full the context goes on at the first position of Y in
the next cycle, with no take and no open record. If X fills before its
successor was taken (an empty pool, or an open that started just as X
filled), the context opens the next superblock lazily. No record in X names
that one, and neither does any when every block of X fails before its middle.
``bft_jrnl`` sees the stream enter a superblock that no record names and holds
back the durable count that FLUSH waits for until a checkpoint round whose
CKPT_START lies past the entry has written its root (:doc:`unit_jrnl`, "Reach
of the replay walk").

The margin is half a superblock: 1,024 positions on the small geometry.
Ahead of the record's unit there can be the journal units and checkpoint
pages already handed over (at most the 64-slot journal ring and four
16-page staging groups) and the positions placed while Y was taken. A failed
program of the record's unit is copied by the recovery round at most 629
positions later (128 originals and fewer than 500 open copies), so the copy
also lands in X while that many positions are left after the original. The
small geometry keeps both with room to spare. A 4-page geometry (512 units
a superblock, margin 256) does not guarantee it under a failure storm. A
record's unit that lands in Y all the same leaves Y unnamed, and ``bft_jrnl``
treats the entry into Y as above.

The successor costs one superblock of the pool for the second half of X's
life. Its take uses the map/journal class, which the table grants while any
superblock is free, and while the pool is empty the opener waits in the take
and holds other opens behind it, as for any map/journal open. The take of an
unclean successor makes ``bft_sbt`` erase it while the map/journal stream
still programs X, so ``bft_sched`` must suspend that erase for urgent
map/journal groups (or let them wait), as it does for any erase.

Ports of note
-------------

.. list-table::
   :header-rows: 1

   * - port
     - notes
   * - ``prg``
     - host and GC groups: die, plane mask, block (the superblock), page,
       group, class, context (``prg_osb``, 0 to 5), urgent
   * - ``mjp``
     - map/journal groups, with the fields of ``prg`` less the class and the
       context. A group waits for room in the four-entry ``jpos`` queue.
   * - ``gt_rd_valid``
     - from ``bft_sched``, with ``gt_rd_group`` and ``gt_rd_index``: the unit
       is read for a DATA beat of a PROGRAM
   * - ``take_cold``
     - high only for the GC cold context
   * - ``close``
     - one-cycle pulse after the SB_CLOSE record is queued, with
       ``close_sum_ok``, ``close_sum_pua`` and ``close_dead`` (the superblock
       was closed with no good block left)
   * - ``srw``
     - summary rewrite request to ``bft_jrnl``: ``srw_sb`` and ``srw_ref``
       (DDR unit address of P2L unit 0 of the superblock's area)
   * - ``srw_done``
     - one answer per request, in request order, no ready: ``srw_done_sb``,
       ``srw_done_ok`` and ``srw_done_pua`` (the new PUA of summary unit 0)
   * - ``gprio``
     - one-cycle pulse per failed host or GC group
   * - ``wcnt_flips``
     - FLIPs taken by ``bft_sbt``, counted by ``bft_wbuf``
   * - ``alloc_fatal``
     - level, set by a DDR write error, cleared by reset
   * - ``arec``
     - SB_OPEN {type 2, context, superblock} and SB_CLOSE {type 3, summary
       unit 0 or UNMAPPED, superblock}, closes ahead of opens
   * - ``m_ddr_ar``, ``m_ddr_r``
     - unused, ``ar_valid`` low and ``r_ready`` high
   * - ``m_ddr_b``
     - ``b_ready`` high out of reset, responses matched to contexts in
       order
   * - ``alloc_events``
     - PROGRAM_FAIL, PAD_UNIT, SB_OPEN and SB_CLOSE pulses

Every ready is low while ``rst_n`` is low and the first cycle after reset
accepts.

Checks
------

``dv/sva/bft_alloc_check.sv`` asserts that a slot arrives on ``wa`` or
``wa_gc`` only when the allocator does not hold it, that host slots come on
``wa`` and GC slots on ``wa_gc``, that every flip is for a held slot, that a
group id is not issued twice before its status, that every status is for an
issued group, that the plane mask is never empty, that no map/journal group
comes on ``prg``, that only one ``take`` is
outstanding, that ``mj_durable_pos`` never moves back and that the walker
never pushes into a full retry or parked queue. For summary rewrites it
asserts one request per superblock, an ``srw_ref`` at the start of a data
context's area, answers in request order, no close before the answer and no
P2L write into the area between request and close. It also records the
id and program status of every map/journal position and asserts that
``mj_durable_pos`` never passes a position unless it programmed or a later
position below the prefix holds a programmed copy of the same unit. ``bft_hs_check``
covers ``prg``, ``mjp``, ``flip``, ``take``, ``badmark``, ``arec``, ``srw``,
``m_ddr_aw`` and ``m_ddr_w``.

Unit test
---------

``dv/unit/wbuf_alloc`` runs ``bft_wbuf`` and ``bft_alloc`` together, wired as
in ``bft_top``, with C++ models of the front end, GC, the map cache, the trim
engine, the superblock table, the scheduler, the journal and DDR. The
map-cache model keeps its own map and decides each CAS, and the test's
expected values come from these models. At the end of each test the valid
count of every superblock, built from the ``wcnt`` stream, the trim
decrements and the random initial map, must equal the references in the
model's final map, and every pending-flip count must be back at zero. The
models also check, in every test:

* that a LAND or MISS never comes before its FLIP (no pending count below
  zero), that there is one FLIP per flip CAS, and that a superblock closes
  only after the FLIPs of all its programmed units;
* that summary units sit in the last positions of their superblock, carry the
  references of P2L units 0, 1, 2 and so on of the area, go out only with no
  P2L write of the area outstanding, and that at close every P2L word of the
  superblock (data, padding and summary markers) is in DDR and
  ``close_sum_ok`` and ``close_sum_pua`` match, and that the SB_CLOSE record
  carries summary unit 0, or UNMAPPED without a good summary;
* that each context alternates its two areas and reuses one only after the
  superblock that used it has closed, and that ``take_class`` matches the
  context;
* that ``gprio`` names the superblock of every failed host or GC group, in
  order, and ``badmark`` the block of every failed group. The model's
  scheduler keeps a fence per (die, block) from a failure to the erase of the
  superblock: a group that ends after a failure of its block and has no plane
  left comes back ABORT, and one with planes left is either OK (ABORT) or
  fails on a plane left. An ABORT gets no mark and no ``gprio``;
* that ``alloc_events[PAD_UNIT]`` pulses once for every pad unit that the
  model's scheduler reads with ``gt_rd_valid`` high;
* for summary rewrites, against the model's own record of which area each
  superblock opened on: that exactly the superblocks with a failed or short
  summary send ``srw``, once every group is back, with the reference of unit
  0 of that area, that every P2L word of the superblock is in DDR at the
  request and nothing writes the area until the close, and that the close
  carries the answer's flag and PUA, as does the SB_CLOSE record.

The journal model answers each rewrite after its own delay, in request order,
with a fresh PUA outside the data superblocks, and as written or not written
at a rate set per test.

A test that makes no progress for 50,000 cycles fails with a watchdog
message, so a hang is a failure and not a time-out. Progress means flip
results, slots or GC slots taken, journal units taken, durable positions or
trim drops. Pads and announced positions do not count, since a broken stream
can pad or copy forever. A second watchdog stops any test that runs past
1,500,000 cycles (the longest passing test takes under 100,000) with a failing
result line, and the run ends at the first failure, so a mutant that hangs the
testbench counts as killed. Run it with ``make unit-wbuf_alloc``. It builds with
``--assert`` and random initial state.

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
   * - flush_lapses
     - a flush with nothing to pad, then three units 100 cycles later: the
       request must have lapsed, so no group goes out until the next flush
   * - program_fail
     - 8 % of groups fail with other dies in flight, badmark, re-placement
   * - fail_all_bad
     - two dies of one plane: a superblock whose two blocks both fail has no
       position left, closes after the group being built and has its summary
       written again; later groups on the failed blocks come back ABORT
   * - mj_durable
     - 600 journal units, forced and random failures, position order and
       the durable prefix
   * - mj_storm
     - every map/journal group from the 3rd to the 20th fails, so copies of
       one round fail many times over; the round must retry to the end
   * - pool_empty
     - no free superblock for 3,000 cycles, then a pool
   * - host_floor
     - host takes refused (the host floor) once the GC contexts are open, with
       more host writes and relocations: from the first host take that waits,
       at least 16 GC groups must be issued in 30,000 cycles, then the floor
       lifts and everything drains
   * - host_wait
     - one host stream, host takes refused once the GC contexts are open:
       while the host take waits, at least 64 relocation CAS results must be
       taken in 30,000 cycles, map results may be refused in under half of
       the cycles (the turns of GC inits), and host slots may be offered in
       under 1,000 cycles, because admission stops at the slot offer
   * - backpressure
     - every ready and valid of the models high only 35 % of the time
   * - reset_mid_traffic
     - reset under host, GC and journal traffic, then a slot request, a GC
       slot request, a GC init and a journal unit in the first cycle after
       reset
   * - random_1, random_2
     - everything together on two seeds, with 800 relocated units each
   * - trim_late_drop
     - drops arriving up to 3,000 cycles after the failed CAS, then every host
       slot must come back to the free list
   * - gc_slots
     - 1,500 relocated units, about a third expecting an address the map no
       longer holds, with host writes and trims on the same GMIs: GC_CAS
       fields, LAND and DEC on success, MISS alone on failure
   * - summary_small_geometry
     - 8 dies, 4 planes, 16 pages, 3 % bad planes, one stream, DDR responses
       up to 200 cycles late: summary positions, references, order after the
       P2L responses, sum PUA, area alternation, summary overhead
   * - summary_fail
     - half of the last-page groups and 3 % of all groups fail, and every
       rewrite is answered not written at once: summaries closed with
       ``close_sum_ok`` low, data sent to the next superblock. Groups queued
       before a failure meet the model's fence and come back ABORT or fail on
       another plane, and every failure is marked once
   * - summary_rewrite
     - four streams, 60 % of the last-page groups and 2 % of all groups fail,
       rewrites answered 200 to 3,000 cycles late and a quarter not written:
       request reference, the area held, closes carrying the answer, at
       least two superblocks waiting at once
   * - retry_full
     - one stream, no bad block, half of the last-page groups fail, and every
       take erases first with its erase status queued behind the program
       statuses, as on a channel: many failed groups come back while the
       context places its summary, so groups are parked and the stream must
       not hang
   * - ddr_write_error
     - an error on the 41st P2L write response: ``alloc_fatal`` rises, holds
       and clears at reset
   * - retire_midway, retire_idle
     - two dies retired from reset and a third added half way, or once the
       traffic has drained: programs stay off the retired dies, their planes
       are marked bad and the superblocks open at the change are padded to
       their close
   * - retire_mj
     - a die of the open map/journal superblock retired while journal units
       flow: at most the group in flight there completes, later units land on
       other dies, positions stay continuous and the planes are marked bad
       for that superblock

All 29 pass with random initial state on Verilator seed 7 (``make
unit-wbuf_alloc``). A walker that waits for room in the retry queue in
mid-group hangs in retry_full and fails on the watchdog.

File sizes
----------

The files below pass 600 lines. Most of each is its port list, declarations
and the port connections of its instances, and the statements that remain
(the last column, counted without blank lines, comments, declarations,
connections and lone ``begin``, ``end`` and ``else``) stay well under the
600-line guide, so each is kept as one module.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - statements
   * - ``bft_alloc_ctx.v``
     - 896
     - 354
   * - ``bft_alloc.v``
     - 1,121
     - 27
