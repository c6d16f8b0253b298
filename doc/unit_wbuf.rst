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
   ``mres_old`` itself (a NAND PUA, UNMAPPED or LOST). The slot then goes to
   ``bft_alloc`` on ``wa``.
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
     - the slot's previous value (the PUA being relocated)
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
the cycle after the result without a table read. GC slots have no init port
yet. Their flag bit is read from the slot table, and ``wsinit`` always clears
it.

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

UPDATE results, CAS results and drops share one event pipeline that takes one
event a cycle. Stage 0 reads the previous value and the flags, and stage 1
computes and writes them back. One level of forwarding covers the event just
ahead, so back-to-back overwrites of one LBA inherit correctly. A CAS or UPDATE
result takes the pipeline ahead of a drop in the same cycle.

``wbuf_mres_ready`` depends only on the fill of the ``wa`` and count queues
(eight entries each, two kept free for events in flight), never on
``mres_valid``. We treat every cycle with ``mres_valid`` and
``wbuf_mres_ready`` high as a transfer, which holds because the map cache
raises ``mres_valid`` only when every consumer is ready.

The count queue holds an increment and a decrement as one entry and sends them
one a cycle on ``wcnt``, increment first, so a decrement never overtakes the
increment it undoes.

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
     - includes every UPDATE result and drop taken up to the request cycle.
       A pv_rd request holds off flips for that cycle.

Levels and events
-----------------

.. list-table::
   :header-rows: 1

   * - output
     - meaning
   * - wbuf_live_count
     - slots handed out and not yet resolved by their CAS result. Registered,
       updated the cycle after the ``wslot`` transfer or the result.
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
   * - descriptor (stream, handle)
     - 4,096 x 36
     - UPDATE results, for ``wa``
   * - flip info (GC flag, generation, GMI)
     - 4,096 x 34
     - flips
   * - previous value, two copies
     - 4,096 x 32 each
     - the event pipeline, and pv_rd or GC flips
   * - flags
     - 4,096 x 2
     - the event pipeline
   * - recycle queue
     - 4,096 x 12
     - the free list

All are one-read one-write (``bft_ram_1r1w``). The handle and previous value
are kept twice because their read ports have no back-pressure.

Reset
-----

Every port's ready is low while ``rst_n`` is low. The first cycle after reset
accepts, because all control state is already reset then. Slots live at reset
are forgotten and every id returns to the free list.

Checks and tests
----------------

``dv/sva/bft_wbuf_check.sv`` asserts that a slot is never handed out twice,
that every flip, UPDATE result and CAS result is for a live slot, that every
drop is for a slot not yet freed, that the live count matches the slots handed
out and that no generation or live count goes below zero. Handshake stability
on ``wslot``, ``wa``, ``wbuf_map`` and ``wcnt`` is checked with
``bft_hs_check``. The unit test is shared with ``bft_alloc`` and described in
:doc:`unit_alloc`.
