bft_wbuf: write buffer
======================

The write buffer keeps one slot for every host unit whose data still sits in a
host buffer. A slot holds the unit's GMI, buffer handle, flush generation,
stream and previous map value. The map holds BUFRES(slot) from the host UPDATE
until the flip. We turn BUFRES(slot) into the programmed PUA with a
compare-and-swap once the program is good, and the slot frees when that CAS
result comes back.

Slot life
---------

#. ``wslot`` hands out a free slot id. After reset the ids come from a counter
   (0, 1, 2 and so on), and later from a recycle queue in the order slots were
   freed, so nothing has to be written before the first slot goes out.
#. ``bft_cmd_in`` fills the slot with a ``wsinit`` pulse before its UPDATE.
#. The host UPDATE result (client HOST, op UPDATE) names the slot in
   ``mres_new`` and the replaced value in ``mres_old``. If the old value is
   BUFRES(s'), the unit was overwritten while still in the buffer, and the new
   slot inherits the previous value of s'. Otherwise the previous value is
   ``mres_old`` itself (a NAND PUA, UNMAPPED or LOST). The slot then waits
   in the host wait queue and goes to ``bft_alloc`` on ``wa``.
#. ``flip`` from ``bft_alloc`` gives the programmed PUA. We send a CAS on
   ``wbuf_map`` that expects BUFRES(slot) and writes the PUA.
#. The CAS result (client WBUF) decides the counts. A success adds one to the
   new PUA's superblock and, if the previous value is a NAND PUA, takes one
   from that superblock. A failure counts nothing because a later write or a
   trim already replaced the entry. Either way the slot is resolved, and
   ``bft_cmd_in`` releases the buffer from the same result.

For example, LBA 7 maps to A in superblock 12. WRITE 1 takes slot 5, whose
UPDATE returns A, so slot 5 keeps A. WRITE 2 of the same LBA takes slot 9 and
its UPDATE returns BUFRES(5), so slot 9 inherits A. Slot 5's CAS then fails
and counts nothing. Slot 9's CAS succeeds, adds one to its new superblock and
takes one from superblock 12. Superblock 12 keeps its count until the
overwrite is on NAND, as the architecture's write path requires.

The PUA travels on the CAS and returns in ``mres_new``, so the slot does not
store it.

GC slots
--------

Relocated units use slots 3,840 to 4,095, a share of 256 slots that
``wslot`` never hands out. The share is a constant (``GC_SLOTS`` in
``bft_wbuf.v``), so host writes can never starve relocation and relocation
can never take more than 256 slots from the host. A GC slot lives like this:

#. ``gslot`` hands out a free id of the share, from its own free list.
#. ``gsinit`` (valid/ready) fills it with the GMI, the GC buffer handle, the
   expected PUA (the victim address) and the cold bit. The init enters the
   event pipeline like a result: the expected PUA becomes the slot's previous
   value, the flip-info RAM gets the GC flag and the GMI, and the slot goes
   to ``bft_alloc`` on ``wa_gc`` with ``wa_gc_cold`` = cold. GC slots wait
   in their own eight-entry queue, apart from the host wait queue, so
   relocations keep moving while a host unit waits for a superblock.
   A GC init enters through a two-entry slice, so ``gsinit_ready`` is the
   room flag of that slice, a register. The head of the slice enters the
   event pipeline while the GC queue has room, except while the map cache
   shows a result for us (see Pipeline) and in a cycle with a ``wsinit``
   pulse, because those share the pipeline and the flip-info write port.
#. The flip sends GC_CAS expecting the previous value, so the relocation
   lands only if the map still holds the victim address.
#. A success lands the unit (LAND on the new superblock) and takes one from
   the victim's superblock (DEC). A failure means a host write or a trim got
   there first, and only the pending flip is dropped (MISS). The slot frees at
   its CAS result in both cases. No buffer release goes out, since the context
   has bit 23 set and ``bft_gc`` frees the handle itself.

For example, GC relocates GMI 900 from A in victim 40 with slot 3,850. If the
host overwrites GMI 900 before the flip, the map holds BUFRES(h) and the
GC_CAS fails: superblock 40 keeps its count until slot h flips and takes it.

CAS request
-----------

.. list-table::
   :header-rows: 1

   * - field
     - host slot
     - GC slot
   * - op
     - CAS
     - GC_CAS
   * - expect
     - BUFRES(slot)
     - the expected PUA of the GC init (the PUA being relocated)
   * - value
     - the programmed PUA
     - the programmed PUA
   * - ctx[11:0]
     - slot
     - slot
   * - ctx[13:12]
     - flush generation
     - 0
   * - ctx[23]
     - 0
     - 1

The generation rides in the context so that the generation count can drop in
the cycle after the result without a table read. The GC flag is read from the
flip-info RAM, which ``wsinit`` writes with the flag clear and the generation,
and ``gsinit`` with the flag set and the expected PUA. The expected PUA of a GC
slot is also its previous value, and it never changes after the init, because
the map never holds BUFRES of a GC slot, so neither an UPDATE nor a drop can
name one.

A flip leaves the flip queue, reads the flip info in that cycle and is
registered twice (the queue entry, then the flip info) before the CAS is
formed from registers and queued. A flip is taken only while the CAS queue has
room for it and for the two flips ahead of it. Both inits are written into the
flip info a cycle after they are taken, from registers. No flip can read a slot
that early, because a slot reaches ``bft_alloc`` only after its init has passed
the event pipeline.

Trim drops
----------

``tdrop`` says a trim replaced BUFRES(slot). We take one from the superblock
of the slot's previous value if it is a NAND PUA and set the previous value to
UNMAPPED. ``bft_trim`` keeps its result ready high and sends its drops later,
so a drop can arrive after the slot's failed CAS. Each slot therefore carries
two flag bits:

.. list-table::
   :header-rows: 1

   * - flag
     - set by
     - meaning
   * - SUPERSEDED
     - an UPDATE result whose old value is BUFRES(slot)
     - a later write replaced the slot, no drop will come
   * - DROPPED
     - a drop before the CAS result
     - the trim's count is done
   * - WAIT_DROP
     - a failed CAS with neither flag
     - a trim replaced the slot and its drop is still on the way

A failed CAS with SUPERSEDED or DROPPED frees the slot at once. One with
WAIT_DROP frees it when the drop arrives. The slot stops being live (for
``wbuf_live_count`` and ``wbuf_gen_busy``) at its CAS result in every case,
because the buffer is already released then. After reset the flag RAM is
cleared one slot a cycle and fresh ids are handed out only behind that sweep.

Pipeline
--------

UPDATE results, CAS results, GC inits and drops share one event pipeline that
takes one event a cycle. The accepted event is registered first, because the
slot address fans out to every bank of the previous-value and flag RAMs. Stage 0
then reads the previous value and the flags from that register, and stage 1
computes them and writes the flags back. The previous value goes into the
stage-2 registers and is written into both copies from there in the next
cycle, since a gate cannot drive a write port that reaches every bank in time.

An event in stage 1 therefore misses the writes of the two events ahead of it.
It takes the value of the event one ahead from the stage-2 registers and that
of the event two ahead from a register of the last write. Both address
compares are made a stage early and registered, so only registers steer the
forwarding mux. Back-to-back overwrites of one LBA inherit correctly this way.
A CAS or UPDATE result takes the pipeline ahead of a GC init, and a GC init
ahead of a drop. The count and GC queues keep three places free for the events
in flight.

Host units wait for a PUA in the host wait queue, which holds slot ids and
has a place for every host slot, so it never fills. The descriptor (stream,
handle and GMI, written at ``wsinit``) is read as a unit moves from the wait
queue into the four-entry output queue of ``wa``. A host unit that waits for a
superblock at a pool floor therefore holds back no map result, and GC_CAS
results, host CAS results and flips keep moving behind it.

Host admission is limited at the slot offer instead. While 16 or more host
units wait in the wait queue and the ``wa`` output queue (a registered count),
``wslot`` offers no further slot, and an offer already up stays up until it is
taken. Without the limit, host writes admitted at a floor pile up in the
buffer, and every unit they overwrite keeps a count in its victim until they
land, so GC cannot empty the victims that would give them a superblock (top
test ``gc_race`` stopped this way with 2,775 live slots). The limit is close
to the twelve places of the host queues before the wait queue, which used to
bound these units by stalling every map result.

``wbuf_mres_ready`` depends on the room of the count queue (eight entries, two
kept free for events in flight) and on the turn described below, never on
``mres_valid`` and never on host placement. ``tdrop_ready`` depends on the
count queue only, apart from the turn.

``mres_valid`` carries the ready of every consumer, so it arrives late in the
cycle. To keep it off the RAM addresses and the stage-one registers, the event
mux is steered by the result fields alone, which are registers in the map
cache. While the fields show an UPDATE result of client HOST or a CAS result of
client WBUF, the pipeline is held for it whether it moves or not, and GC inits
and drops wait. A GC init or drop held off this way gets the next cycle (the
turn), in which ``wbuf_mres_ready`` is low for results of ours. The turn is
also set during reset, as the result fields are not reset, so a GC init or a
drop is taken in the first cycle after reset. At most every other cycle goes
to GC inits and drops while both kinds of work wait.

We treat every cycle with ``mres_valid`` high as a transfer, which holds because
the map cache raises ``mres_valid`` only when every consumer is ready
(``a_mres_ready`` in the checker).

Count transfers
---------------

``wcnt`` carries one operation a transfer in ``wcnt_op``:

.. list-table::
   :header-rows: 1

   * - op
     - sent when
     - superblock
   * - FLIP (2)
     - a flip from ``bft_alloc`` enters the flip queue
     - of the programmed PUA
   * - LAND (3)
     - that CAS succeeded
     - of the programmed PUA
   * - MISS (4)
     - that CAS failed
     - of the programmed PUA
   * - DEC (1)
     - a landed flip or a trim drop retires a previous NAND value
     - of the previous value (for a GC slot, the expected PUA)

INC (0) is not sent, since every increment comes with a landed flip. Every
flip CAS, host or GC, gives exactly one FLIP and then one LAND or MISS, so the
pending-flip count of every superblock returns to zero. FLIPs wait in their
own four-entry queue and go ahead of results, and ``flip_ready`` is high only
while that queue has room. A FLIP is queued before its flip reaches the CAS
queue, so the table never sees a LAND or MISS before its FLIP. A LAND and its
DEC travel as one entry and go one a cycle, LAND first. An offer that waits
keeps its choice, so the payload holds until ready.

The FLIP is counted as the flip enters the flip queue, not as its CAS leaves,
so the close of a superblock, which waits for its FLIPs, never waits for the
map cache. With an eight-entry host queue in front of ``wa`` this once closed a
loop: the area of the next superblock of a stream waited for that close, host
units waited in ``wa`` for that superblock, and the full queue held back the
map results that the CAS queue waited for (top test ``gc_race``). The host
wait queue now has room for every host slot, and the early FLIP keeps the
close independent of the map cache in any case.

``wcnt_flips`` counts the FLIPs taken. ``bft_alloc`` holds the close of a
superblock until this count has passed every flip it sent for it, so
``bft_sbt`` always sees the FLIPs of a superblock before its close.

``wcnt_pairs_in`` and ``wcnt_pairs_out`` give ``bft_gc`` the same kind of
fence for decrements: once the second has passed a mark taken from the first,
every decrement queued before the mark is in the table.

Read ports
----------

.. list-table::
   :header-rows: 1

   * - port
     - data next cycle
     - notes
   * - whrd
     - buffer handle
     - valid for at least three cycles after the slot's CAS result
   * - pv_rd
     - previous value
     - includes every UPDATE result and drop taken before the request cycle
       (one taken in the request cycle itself is not seen). A pv_rd request
       holds off flips for that cycle.

``pv_rd`` reads its own copy of the previous value, addressed by
``pv_rd_slot`` with no logic in between. The events taken in the three cycles
before the request are still in the pipeline or in its write registers, so
their slot compares are registered in the request cycle and select the answer
in the next one. For example, a drop of slot 12 taken in the cycle before a
``pv_rd`` of slot 12 is in stage 0 at the request, and the answer is UNMAPPED
from a register. Only an inheriting UPDATE taken in that cycle is answered
from the stage-1 read of the other copy.

Levels and events
-----------------

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - wbuf_live_count
     - host and GC slots handed out and not yet resolved by their CAS result.
       Registered, updated the cycle after the ``wslot`` or ``gslot`` transfer
       or the result.
   * - wcnt_flips
     - running count (16 bits, wrapping) of FLIPs taken on ``wcnt``
   * - wcnt_pairs_in
     - running count (16 bits, wrapping) of entries pushed into the count
       queue behind the FLIPs: a flip result, or a drop whose previous value
       is a NAND address. A result taken from the map cache in cycle c is
       counted from cycle c + 3.
   * - wcnt_pairs_out
     - running count (16 bits, wrapping) of those entries whose last
       operation ``bft_sbt`` has taken: the DEC, or the LAND or MISS of a
       flip whose previous value is not a NAND address
   * - wbuf_gen_busy[g]
     - some live slot belongs to flush generation g. Raised the cycle after
       ``wsinit`` and dropped the cycle after the last CAS result of g.
   * - wbuf_events[0]
     - pulse per successful flip
   * - wbuf_events[1]
     - pulse per failed flip

RAMs
----

.. list-table::
   :header-rows: 1

   * - RAM
     - size
     - read by
   * - handle
     - 4,096 x 32
     - whrd
   * - descriptor (stream, handle, GMI)
     - 4,096 x 67
     - units leaving the host wait queue, for ``wa``
   * - host wait queue
     - 4,096 x 12
     - ``wa``
   * - flip info (GC flag, GMI, and the expected PUA of a GC slot or the
       generation of a host slot)
     - 4,096 x 64
     - flips
   * - previous value, two copies
     - 4,096 x 32 each
     - the event pipeline, and pv_rd
   * - flags
     - 4,096 x 2
     - the event pipeline
   * - recycle queues
     - 4,096 x 12 (host) and 256 x 12 (GC)
     - the free lists

All are one-read one-write (``bft_ram_1r1w``). The handle and previous value
are kept twice because their read ports have no back-pressure.

Reset
-----

Every port's ready is low while ``rst_n`` is low. The first cycle after reset
accepts, because all control state is already reset then. Slots live at reset
are forgotten and every id returns to the free list.

Timing
------

Before placement the netlist has no buffer trees, so a net that reaches every
bank of a RAM (32 macro pins, about 160 fF) takes about 1,300 ps behind a gate
and about 600 ps behind a flop. Every write port of the unit is therefore
driven from registers (the stage-2 previous value, the delayed flip-info
write), the event pipeline reads from registered addresses, and the ``pv_rd``
and ``whrd`` addresses go from the ports to the banks with no logic between.
The outputs come from registers or a few gates behind them, with the
exceptions below.

``make synth SYNTH_TOP=bft_wbuf`` times the unit alone, with inputs arriving
40% of the period after the clock edge and outputs required 40% before the
next one:

.. list-table::
   :header-rows: 1

   * - RTL
     - worst slack (ps)
     - failing endpoints
     - worst path
   * - before the write registers
     - -2,151
     - 3,108
     - forwarding compare through the previous-value write data, which
       drove 66 loads from one gate, to ``pv_rd_value``
   * - this tree
     - +102
     - 0
     - ``mres_client`` input through the result decode to the
       ``tdrop_ready`` output (an input-to-output path, which has 20% of the
       period). The worst register path, from the flip queue head through the
       flip-info read address to ``f1_slot_reg``, has +129

Three exceptions remain:

* ``wbuf_mres_ready`` and ``tdrop_ready`` are decoded from the registered
  result fields of the map cache (client and op), the registered ``wsinit``
  of ``bft_cmd_in`` and our own room and turn registers, about six gates. The
  event mux must know in the same cycle whether a result of ours takes the
  pipeline, so the choice cannot move a cycle earlier without a slice on the
  result stream.
* ``pv_rd_value`` and ``whrd_handle`` are read ports with the data in the next
  cycle. They come from the macros through the 32-way bank mux, and
  ``pv_rd_value`` through a forwarding mux whose selects are registers. The
  worst of these paths starts at the stage-2 write data (618 ps behind the flop
  with its 66 loads) and reaches the port at 910 ps.
* The stage-2 write data and the stage-0 read address each drive 64 or more
  macro pins from one flop. The layout flow's repair step buffers them, as it
  does every high-fanout net, so they are not duplicated in the RTL (synthesis
  would merge the copies).

In the whole design ``pv_rd_slot`` and ``pv_rd_valid`` reach the banks of the
``pv_rd`` copy directly, so they must leave the map cache from registers. The
whole design has not been synthesized again with this RTL.

Checks and tests
----------------

``dv/sva/bft_wbuf_check.sv`` asserts that a slot is never handed out twice,
that ``wslot`` ids lie below 3,840 and ``gslot`` ids at or above it, that a
GC init is for a live GC slot, that context bit 23 of a CAS result marks
exactly the GC slots, that every flip, UPDATE result and CAS result is for a
live slot, that every drop is for a slot not yet freed, that the live count
matches the slots handed out and that no generation or live count goes below
zero, that neither ``wa`` queue nor the host wait queue is pushed while full,
that ``mres_valid`` comes only with ``wbuf_mres_ready``, that ``wcnt_op`` is
always DEC, FLIP, LAND or MISS, and that no flip reads the flip info of a slot
in the cycle its delayed init write lands. Handshake stability on ``wslot``, ``gslot``, ``wa``, ``wa_gc``, ``wbuf_map`` and ``wcnt`` is
checked with ``bft_hs_check``. The unit test is shared with ``bft_alloc`` and described in
:doc:`unit_alloc`.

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
   * - ``bft_wbuf.v``
     - 933
     - 258
