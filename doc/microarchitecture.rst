Bressay-FTL microarchitecture
=============================

Bressay-FTL is built from twelve units and a DDR arbiter, all instantiated by
``bft_top`` with no logic of their own. Every unit runs on the one clock and
the one synchronous active-low reset. Widths, codes and record formats are
defined once in ``rtl/include/bft_defs.vh`` and every unit includes it.

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - role
     - main storage
   * - bft_cmd_in
     - host command acceptance, tag table, translation, granule tracker,
       active-trim table, flush generations, read pool, completion merge
     - tag table 1,024 entries, tracker 4,096 buckets, read pool 1,024 entries
   * - bft_cfg
     - config queue, namespace and extent tables, epoch commit
     - extent table 2 banks x 3 copies x 2,048 x 11 bits, clean marks
       2,048 x 11 bits
   * - bft_mapc
     - the map cache and the only place where map entries change
     - data 8,192 x 256 bits, tags 128 x 8, 32 MSHRs
   * - bft_wbuf
     - write-buffer slots, previous-value chain, flips, generation counts
     - 4,096 slots
   * - bft_alloc
     - open superblocks, striping, program groups, P2L logging
     - group table 256 x 16 units
   * - bft_sbt
     - superblock table, valid counts, free pool, bad maps, erases
     - 1,024 entries, bad maps 1,024 x 256 bits
   * - bft_sched
     - die queues, channel arbitration, suspend, status routing
     - 64 x 16 queue entries
   * - bft_jrnl
     - journal records and units, durability, checkpoint, replay
     - 2 x 4 KiB staging in DDR
   * - bft_trim
     - background unmap of trimmed ranges
     - current range
   * - bft_csr
     - APB registers, counters, interrupts, debug window
     - registers
   * - bft_ddr_arb
     - merges the DDR clients onto m_axi
     - per-client response routing

Conventions
-----------

Every inter-unit transfer is a valid/ready handshake unless the table says
"pulse" (a one-cycle strobe with no backpressure) or "read port" (a request in
one cycle and the answer in the next, with no backpressure). A valid, once
asserted, holds with stable payload until ready. Units register their outputs
at the boundary wherever the stage budget allows.

Every signal that leaves a unit comes from a register or from a few gates of
one, so that no path chains the logic of two units in one cycle. The
exceptions are below, each with the reason it stays.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - signal
     - why it is not a register
   * - ``wbuf_mres_ready``, ``tdrop_ready`` (``bft_wbuf``)
     - decoded in about six gates from the registered client and operation
       fields of the map-cache result, the registered ``wsinit_valid`` of
       ``bft_cmd_in`` and the unit's own room and turn registers. The event
       mux must know in the result's own cycle whether the result takes the
       pipeline, and deciding a cycle earlier would need a slice on the
       result stream
   * - ``pv_rd_value`` (``bft_wbuf``)
     - a read port with next-cycle data, from the banks of its own copy
       through the bank mux and a forwarding mux whose selects are registers.
       Only an inheriting UPDATE in stage 1 is answered from the other copy.
       It reaches the port at about 910 ps in the unit run, and registering it
       would add a cycle to the checkpoint COPY path of ``bft_mapc``, which
       registers the value before merging it into its row
   * - ``whrd_handle`` (``bft_wbuf``)
     - a read port: macro output through the bank mux, as for any RAM
   * - ``xlat_rsp_gmi_first``, ``xlat_rsp_gmi_last`` (``bft_cfg``)
     - the extent bits are the outputs of the translation RAMs through their
       row mux and the bank mux, about 410 ps after the edge in the unit run.
       The RAMs read from registered indexes, and a result register would
       add a cycle to the hit-to-dispatch path
   * - ``pace_allow`` (``bft_gc``)
     - a few gates of the pacing registers and the registered ``host_fit`` of
       ``bft_alloc``, because a credit spent by a ``wslot`` transfer must be
       seen in the next cycle
   * - ``vic_req_policy`` (``bft_gc``)
     - one gate on the committed GC_TUNE policy register
   * - ``take_ready`` (``bft_sbt``)
     - two gates from ``take_class``, which ``bft_alloc`` decodes from its
       stream register, through the floor compares of the pool. The opener
       offers a host or GC take only in a cycle where the pool would grant
       it, so a take refused at the floor never holds the opener while the
       map/journal or a GC stream needs a superblock
   * - ``op_ref`` and ``ar_addr`` of the REPLAY walk (``bft_jrnl``)
     - the sum of the ``reg_ckpt_base`` input and a walk counter.
       ``reg_ckpt_base`` is a ``bft_csr`` register that firmware sets before
       REPLAY, so in the whole design the add starts at a flop

A unit run times such a signal from an input port at 40% of the cycle to an
output port at 60%, and the last two miss that 20% window alone
(``make synth SYNTH_TOP=<unit>``, see Synthesis, Results). In the whole
design they start at flops of the neighbouring units.

Map operations
--------------

Every map-cache client drives the same bundle: ``*_map_valid``,
``*_map_ready``, ``*_map_op``, ``*_map_gmi``, ``*_map_value``,
``*_map_expect`` and ``*_map_ctx``. The context is returned untouched with the
result and means what the client wants it to mean.

.. list-table::
   :header-rows: 1

   * - op
     - fields used
     - effect and result
   * - LOOKUP
     - gmi
     - ``old`` is the entry
   * - UPDATE
     - gmi, value
     - entry := value; ``old`` is the previous entry
   * - CAS
     - gmi, value, expect
     - if entry = expect then entry := value and ``ok`` = 1; ``old`` is the
       entry before
   * - UNMAP
     - gmi (segment and first entry), value[5:0] (last entry)
     - entries first..last of the segment := UNMAPPED; one result per 256-bit
       row touched with ``row`` holding the eight old entries and
       ``row_mask`` the entries changed; ``last`` on the final row. Does not
       allocate on a miss.
   * - CLEAN
     - gmi (segment)
     - write back the segment if dirty and keep it
   * - COPY
     - gmi (segment), value (DDR unit address of the staging page)
     - copy the segment to DDR staging with every BUFRES(s) replaced by the
       previous value that ``bft_wbuf`` holds for slot s (ordering rule 8)
   * - RAW_WRITE
     - gmi, value
     - entry := value, no result effects elsewhere (replay)
   * - CLEAN_ALL
     - none
     - write back every dirty segment; one result when done
   * - INVAL_ALL
     - none
     - drop every segment without write-back; one result when done
   * - GC_LOOKUP
     - gmi
     - as LOOKUP, non-allocating
   * - GC_CAS
     - gmi, value, expect
     - as CAS, non-allocating

Results leave ``bft_mapc`` in one stream in pipeline order (``mres_*``) with
the client id of the request (``mres_client``). Each consumer drives its own
ready (``cmd_mres_ready``, ``wbuf_mres_ready``, ``trim_mres_ready``,
``jrnl_mres_ready``, ``csr_mres_ready``) and a result moves only when all of
them are high, so the pipeline stalls rather than drop a result. ``bft_mapc``
raises ``mres_valid`` only in a cycle where every ready is high, so
``mres_valid`` is itself the transfer strobe and every consumer takes the
result in that cycle. A consumer must not make its ready depend on
``mres_valid``. ``mres_new`` is the value
written (or the value offered, for a failed CAS). Every row result of an UNMAP
carries the request's ``gmi`` and ``value`` in ``mres_gmi`` and ``mres_new``,
so a consumer knows the segment and the entry range from any row.

Consumers of the result stream:

.. list-table::
   :header-rows: 1

   * - consumer
     - takes
   * - bft_cmd_in
     - host LOOKUP results (read dispatch, ZERO, HIT, media error), host UPDATE
       results (write acknowledgement), WBUF CAS results of host slots (buffer
       release record)
   * - bft_wbuf
     - host UPDATE results (previous-value chain), WBUF CAS results (counts,
       slot free)
   * - bft_trim
     - TRIM UNMAP row results (count decrements, BUFRES previous-value drops)
   * - bft_jrnl
     - successful WBUF and GC CAS results (map-set record), last UNMAP row of
       a segment (trim record), JRNL results
   * - bft_csr
     - CSR results (clean-all done)

Host write path
---------------

.. list-table::
   :header-rows: 1

   * - bundle
     - from, to
     - kind
     - meaning
   * - wslot
     - wbuf to cmd_in
     - valid/ready
     - a free slot id; ready takes it
   * - wsinit
     - cmd_in to wbuf
     - pulse
     - fill slot: GMI, buffer handle, flush generation, host stream. Sent at
       or before the UPDATE for that slot
   * - host UPDATE
     - cmd_in to mapc
     - map op
     - value = BUFRES(slot), ctx = {tag, slot}
   * - wa
     - wbuf to alloc
     - valid/ready
     - host slot ready for a PUA, after its UPDATE result: slot, host
       stream, handle, GMI
   * - wa_gc
     - wbuf to alloc
     - valid/ready
     - GC slot ready for a PUA, after its ``gsinit``: slot, cold, GC buffer
       handle, GMI. Its own queue at both ends, so a host unit that waits for
       a superblock never holds up a relocation, and the reverse
   * - flip
     - alloc to wbuf
     - valid/ready
     - slot programmed at pua; wbuf sends the CAS
   * - wcnt
     - wbuf to sbt
     - valid/ready
     - one valid-count increment (dec = 0) or decrement (dec = 1) of sb
   * - whrd
     - cmd_in to wbuf
     - read port
     - buffer handle of a slot (for HIT and release records)
   * - wbuf_gen_busy
     - wbuf to cmd_in
     - level
     - bit g set while any live slot belongs to flush generation g
   * - pv_rd
     - mapc to wbuf
     - read port
     - previous value of a slot, for COPY
   * - tdrop
     - trim to wbuf
     - valid/ready
     - a trim replaced BUFRES(slot): wbuf decrements the count of the slot's
       previous NAND value, if any, and sets the previous value to UNMAPPED

A slot's context on the CAS result is its slot number in ``ctx[11:0]`` and its
flush generation in ``ctx[13:12]``. Bit 23 of the context marks a GC slot,
whose buffer is not released on m_cpl, and for a GC slot ``wa_stream[0]``
selects the cold (1) or hot (0) GC stream. A ``pv_rd`` answer includes every
UPDATE result and trim drop taken before the request cycle.

Program path
------------

.. list-table::
   :header-rows: 1

   * - bundle
     - from, to
     - kind
     - meaning
   * - prg
     - alloc to sched
     - valid/ready
     - one program group for a die: plane mask, block, page, group id, class
       (host, GC, map/journal), open superblock context, urgent. Its op id is
       {PROGRAM, group}
   * - gt_rd
     - sched to alloc
     - read port (combinational index, data next cycle)
     - data reference of unit ``index`` of ``group``, where index is {plane,
       unit} with the plane number itself, not its rank in the mask; kind 0
       is a buffer handle, 1 a DDR unit address. ``gt_rd_valid`` marks a
       read for a DATA beat, which counts a pad unit
   * - pst
     - sched to alloc
     - valid/ready
     - status of a program op id, die and failing plane
   * - jal
     - jrnl to alloc
     - valid/ready
     - one 4 KiB map/journal-stream unit staged in DDR (ref = DDR unit
       address), jrnl's id for it, urgent if a FLUSH or commit waits on it
   * - jpos
     - alloc to jrnl
     - pulse
     - the stream position and PUA given to a jal unit when its group is
       handed to sched
   * - mj_durable_pos
     - alloc to jrnl, csr
     - level
     - every map/journal-stream position below this value is programmed
   * - mj_urgent
     - jrnl to sched
     - level
     - a FLUSH or commit waits on the map/journal stream; sched treats
       queued map/journal groups as urgent
   * - mj_pad
     - jrnl to alloc (its ``mj_urgent`` input)
     - level
     - alloc pads and issues its partial map/journal group; high only until
       the forced unit has its position, or when a round has handed over no
       unit for 64 cycles
   * - take, got
     - alloc to sbt, sbt to alloc
     - valid/ready then pulse
     - take a free superblock (cold selects a high erase count); got returns
       it already erased. A host or GC take is offered only while
       ``take_ready`` is high, and withdrawn otherwise; only the map/journal
       take waits in the handshake
   * - close
     - alloc to sbt
     - pulse
     - superblock closed
   * - badrd
     - alloc to sbt
     - read port
     - bad map of a superblock, bit (die * 4 + plane)
   * - badmark
     - alloc to sbt
     - valid/ready
     - mark block (sb, die * 4 + plane) bad after PROGRAM_FAIL
   * - arec, srec
     - alloc, sbt to jrnl
     - valid/ready
     - superblock open, close, erase and bad-block records
   * - ers, est
     - sbt to sched, sched to sbt
     - valid/ready
     - erase of one die's planes of a block, and its status

Snapshots and map clean
-----------------------

.. list-table::
   :header-rows: 1

   * - bundle
     - from, to
     - kind
     - meaning
   * - ssnap
     - jrnl to sbt
     - held request, done pulse
     - one superblock table entry for the checkpoint's SBT snapshot
   * - csnap
     - jrnl to cfg
     - held request, done pulse
     - one namespace entry (address 0 to 31) or extent entry (address 32 + i)
       of the active bank for the config snapshot
   * - xfill
     - cfg to jrnl
     - valid/ready, then done pulse
     - fill map pages [first, end) of an extent with UNMAPPED before a create
       commits; done follows the last write response

A held request stays up with a stable payload until its one-cycle done pulse,
drops in the next cycle and stays low for at least one cycle.

Host reads
----------

``bft_cmd_in`` sends a translated host read (``hrd``) with its PUA, op id
{HOST_READ, pool entry} and destination handle. ``hrd_space`` is a credit of
one read per die: bit d is set while die queue d holds a place for a host read
and no host read for die d is on its way in. A read for die d may be presented
only while bit d is set, and the bit drops in the cycle after the read is
taken, so a full die queue never blocks another die's reads. ``hrd_ready``
only says that the scheduler's input slice has room. Status comes back on
``hrst``.

Journal and flush
-----------------

``bft_wbuf`` updates ``wbuf_gen_busy`` and ``bft_jrnl`` updates
``jrnl_append_count`` in the cycle after they consume the same map result,
and ``bft_trim`` pulses ``trdone`` no earlier than the cycle after the
journal consumed the last row result of the trim. ``jrnl_append_count`` counts records appended and ``jrnl_durable_count``
counts records whose journal unit lies below the durable position. A unit that
needs a record durable takes ``jrnl_append_count`` after its record went in
and waits until ``jrnl_durable_count`` reaches it. ``jforce_host`` is a pulse
from ``bft_cmd_in`` asking the journal to close and issue its open unit as
urgent. ``flush_pad`` is a pulse asking ``bft_alloc`` to pad and issue every
partial host and GC group.

The config record (``cfgrec``) has priority over every other record source,
and ``bft_cfg`` flips the epoch in the cycle the record is accepted.

DDR client port
---------------

``bft_mapc``, ``bft_alloc`` and ``bft_jrnl`` each drive a simplified AXI
port (``m_ddr_*``): ``ar`` (address, len = beats - 1), ``r`` (data, last, err),
``aw``, ``w`` (data, strobe, last) and ``b`` (err). ``bft_ddr_arb`` gives each
client one AXI ID, so each client sees its reads and its writes complete in
order. A client offers a write address only with the whole burst ready to
stream, and raises the first data beat together with the address. The arbiter
grants one burst at a time and takes data beats only after their address, so a
burst that stalls part-way can never hold the data channel while another
client's write is needed for it to finish. Every client accepts its read beats
and write responses without waiting on another DDR transfer.

Garbage collection
------------------

``bft_gc`` chooses victims through the victim index of ``bft_sbt``, reads
each victim's summary into DDR staging, checks every P2L word against the map
and relocates the units that the map still holds at the victim address. The
bundles below join it to the other units.

.. list-table::
   :header-rows: 1

   * - bundle
     - from, to
     - kind
     - meaning
   * - vic_req, vic_rsp
     - gc to sbt, sbt to gc
     - valid/ready, then pulse
     - ``vic_req_policy`` (0 greedy, 1 cost-benefit) and ``vic_req_prio``
       (take a superblock queued for priority GC first). The answer gives
       ``vic_rsp_none`` or a victim with ``vic_rsp_sb``, ``vic_rsp_count``,
       ``vic_rsp_cold`` (old data, relocate to the cold stream),
       ``vic_rsp_sum_ok`` and ``vic_rsp_sum_pua``. The victim leaves the index
       and takes state VICTIM.
   * - vzero
     - sbt to gc
     - pulse
     - the count of superblock ``vzero_sb``, in state VICTIM, reached zero
       (also sent at selection when the count is already zero)
   * - gce
     - gc to sbt
     - valid/ready
     - erase the emptied victim ``gce_sb``. ``bft_gc`` sends it only once
       ordering rule 6 holds. ``bft_sbt`` erases every good block, counts the
       erase, journals SB_ERASE and returns the superblock to the free pool
   * - gprio
     - alloc to sbt
     - pulse
     - queue superblock ``gprio_sb`` for priority GC (program failure)
   * - gbad
     - gc to sbt
     - held request, done pulse
     - bad map of superblock ``gbad_sb`` (bit die * 4 + plane), valid in the
       cycle of ``gbad_done``, for the summary walk
   * - gcnt
     - gc to sbt
     - valid/ready
     - one valid-count decrement of ``gcnt_sb``, for an entry set to LOST
   * - gslot
     - wbuf to gc
     - valid/ready
     - a free slot for a relocated unit, from a share of the 4,096 slots that
       host writes cannot take
   * - gsinit
     - gc to wbuf
     - valid/ready
     - relocated unit ready to place: slot, GMI, GC buffer handle, expected
       PUA (the victim address), cold, in a later cycle than the ``gslot``
       transfer of that slot. ``bft_wbuf`` records it and sends the slot to
       ``bft_alloc`` on ``wa_gc``. ``gsinit_ready`` is the room flag of a
       two-entry slice in ``bft_wbuf``, a register, so it never depends on
       the map results or the host queue
   * - gc_map
     - gc to mapc
     - map op
     - GC_LOOKUP of each P2L word (ctx carries the word's position), and
       GC_CAS to LOST after an uncorrectable relocation read. Results come
       on the result stream with client GC; ``gc_mres_ready`` is the consumer
       ready
   * - gcr, gst
     - gc to sched, sched to gc
     - valid/ready
     - one unit READ: PUA, op id {GC_READ, index}, reference and
       ``gcr_kind`` (buffer handle for a relocation, DDR unit address for a
       summary unit), and its status. ``gst_ready`` is high outside reset,
       since a held status would block its channel's later statuses
   * - s3 DDR client
     - gc to ddr_arb
     - DDR client port
     - reads of the summary staging area
   * - rfence
     - gc to cmd_in, cmd_in to gc
     - pulse, then pulse
     - ``rfence_req`` asks for, and ``rfence_done`` reports, the moment when
       every host read translated before the request has entered its die
       queue (ordering rule 6)
   * - pace
     - gc to cmd_in and alloc
     - level
     - ``pace_allow`` lets a host unit take a slot; ``pace_spend`` (a pulse
       from the top, the ``wslot`` transfer) spends one credit.
       ``pace_stop`` (pacing has held the host back for 512 cycles) asks
       ``bft_alloc`` to pad partial host groups once every admitted host
       unit is placed
   * - host deficit
     - alloc to gc
     - level
     - ``host_need``: superblocks that admitted host units still have to
       take; ``host_fit``: every host stream in use has room in its open
       superblock for one more unit; ``host_owe``: host contexts with
       nothing pending whose next unit would owe a superblock. ``hadm_valid`` and ``hadm_stream``
       (the ``wsinit`` pulse and stream, cmd_in to alloc) count admissions
   * - gc_pad
     - gc to alloc
     - level
     - pad the partial GC groups: no victim relocates any more and one waits
       for the flips of its last relocations. ``gc_quiet`` (one bit per GC
       stream): nothing on its way to that stream for 256 cycles, so it may
       be padded for a retired die
   * - pool floors
     - gc to sbt
     - level
     - ``take`` of a host context is granted only while the free count is
       above ``floor_host`` (1), a GC context above ``floor_gc``
       (``host_need``, plus 1 unless ``mj_parked`` says the map/journal
       stream holds its next superblock); the map/journal context may take
       the last superblock
   * - gc tuning
     - cfg to gc
     - level
     - committed GC_TUNE values ``gc_low``, ``gc_high``, ``gc_reserve``,
       ``gc_policy``; they change at an epoch commit
   * - io enable
     - cfg to gc
     - level
     - ``cfg_io_enable``; GC asks for no victim before REPLAY completes,
       because the valid counts are rebuilt until then

``wcnt`` from ``bft_wbuf`` carries ``wcnt_op`` (3 bits) in place of
``wcnt_dec``: 0 INC and 1 DEC of the valid count, 2 FLIP (a flip for a slot
programmed into the superblock was queued: pending flips + 1), 3 LAND (that
CAS succeeded: count + 1 and pending flips - 1) and 4 MISS (that CAS failed:
pending flips - 1). ``bft_sbt`` keeps the pending-flip count per superblock,
and a closed superblock enters the victim index only when it is zero, so no
live slot still expects to land in a victim.

A relocated unit's CAS result (client WBUF, context bit 23 set) is also seen
by ``bft_gc``, which frees the GC buffer handle and counts the victim's live
relocations down.

Summary units
-------------

Every data superblock carries its own P2L. The P2L area of a context in DDR
holds one 4 KiB unit per page, unit k holding the words of page k, so a
superblock needs one summary unit per page of its blocks. ``bft_alloc``
places those units, from the P2L area (DDR references), in the last good
positions of the superblock, unit 0 first, after every P2L write of the
superblock has its response. ``close`` carries ``close_sum_ok`` and
``close_sum_pua``, the PUA of summary unit 0, and ``bft_sbt`` keeps them per
superblock. ``close_mj`` marks the close of a map/journal superblock, which
``bft_sbt`` keeps out of the victim index. Summary unit k is found by walking the superblock's positions in
placement order from summary unit 0, skipping blocks that the bad map marks.
A program failure in a summary group closes the superblock with
``close_sum_ok`` low. Each context has two P2L areas and uses them in turn, and
an area is reused only after the summary of the superblock that used it has
programmed.

The P2L region in DDR starts at ``P2L_BASE`` and holds 16 areas of 16 MiB,
area 2c + b being copy b of context c, followed by the GC staging area of
2 x 16 MiB, into which ``bft_gc`` reads the summaries of up to two victims.
The region is 288 MiB in all.

A superblock with no summary (a summary program failed, or it was open at a
power cut) is relocated by a scan of the map region instead: ``bft_gc`` first
has every dirty map segment written back (CLEAN_ALL), then reads the map
region and checks every entry that points into the victim with GC_LOOKUP.
Entries can only leave a closed superblock, so the scan misses none.

Recovery
--------

REPLAY in ``bft_jrnl`` loads the snapshots and rebuilds the counts through
these bundles.

.. list-table::
   :header-rows: 1

   * - bundle
     - from, to
     - kind
     - meaning
   * - sld
     - jrnl to sbt
     - valid/ready
     - write superblock ``sld_sb`` whole: state, erase count, unclean, summary
       flag and PUA, valid count zero. FREE puts it in the free pool, any
       other state takes it out
   * - rcnt
     - jrnl to sbt
     - valid/ready
     - add ``rcnt_add`` (22 bits) to the valid count of ``rcnt_sb``, for the
       count rebuild of the map scan
   * - cld
     - jrnl to cfg
     - valid/ready, then done pulse
     - load one namespace entry (address 0 to 31) or extent entry (32 + i) of
       the config snapshot into both banks, with the epoch
   * - crep
     - jrnl to cfg
     - valid/ready
     - apply a CONFIG record from the journal walk to the tables, as its
       commit did, without a completion

Superblocks open at the cut are closed with no summary. Unmapping ranges
recorded in the config snapshot or in a CONFIG record restart through
``bft_cfg`` and ``bft_trim`` once REPLAY completes.

Rules kept by every unit
------------------------

* Pacing grants host units only against PUAs already reserved in the stream's
  open or newly taken superblock, so an admitted WRITE never waits for a
  superblock that GC must free first. Each host stream keeps room for
  reprogramming the slots of a failed group.
* A superblock becomes a GC candidate only once it is closed and no live slot
  has its destination PUA in it. Ordering rule 6 also waits for that.
* REPLAY writes a root before it completes and before GC starts. That root
  keeps the old checkpoint and journal span and names the start of the new
  journal. A format writes a first root.
* The replay walk ends only after a full stripe of erased positions. Before
  that it skips erased positions and accepts only the next expected journal
  sequence number.
* DIE_RETIRE completes only after every live map/journal-stream unit on the
  die has been rewritten elsewhere, a checkpoint round has finished and the
  valid roots lie on other dies.
* A shrink records the removed LBA range, including a partial extent, as
  unmapping in its config record and in the config snapshot until the unmap
  records of the range are durable. REPLAY restarts the unmap of every such
  range.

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
   * - ``bft_csr.v``
     - 717
     - 308
   * - ``bft_top.v``
     - 1,946
     - 17
