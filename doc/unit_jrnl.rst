bft_jrnl
========

``bft_jrnl`` turns map changes into 64-bit journal records, packs them into
4 KiB journal units (:doc:`formats`), stages the units in a DDR ring and hands
them to ``bft_alloc`` for the map/journal stream. A unit stays in the ring
until its stream position is durable, and ``jrnl_durable_count`` counts the
records of the durable units, which is what FLUSH and config commits wait on.
REPLAY runs the format path. A CHECKPOINT appends and forces its round-start
record, and the rest of the round is not built yet (see `What is not built`_).

The unit is split into four modules:

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - bft_jrnl_collect
     - record selection, append count, unit assembly, DDR staging writes
   * - bft_jrnl_units
     - ring bookkeeping, hand-off on jal, positions, durable count, urgency
   * - bft_jrnl_replay
     - REPLAY format path: SBT format, UNMAPPED fill, INVAL_ALL, journal reset
   * - bft_jrnl_ckpt
     - CHECKPOINT round start
   * - bft_jrnl
     - the four above, the DDR write mux and the event pulses

Records
-------

At most one record is appended a cycle. The sources, in priority order, are:

.. list-table::
   :header-rows: 1

   * - source
     - record
   * - cfgrec (bft_cfg)
     - the CONFIG record, taken as it comes
   * - checkpoint round start
     - CKPT_START with the round number
   * - arec (bft_alloc)
     - SB_OPEN and SB_CLOSE, taken as they come
   * - srec (bft_sbt)
     - SB_ERASE and BAD_BLOCK, taken as they come
   * - map results
     - a map set ``{1, gmi, new}`` for every result of client WBUF or GC with
       op CAS or GC_CAS and ``ok`` set; a TRIM record for the row result of a
       TRIM-client UNMAP that has ``last`` set, built from ``mres_gmi`` and
       ``mres_new[5:0]``

``jrnl_mres_ready`` is a function of the result payload, the side sources'
valids and the unit's own state, never of ``mres_valid``. It is high for a
result that makes no record, so the journal only stalls the map cache when it
must take a record and cannot. We treat ``mres_valid && jrnl_mres_ready`` as the
transfer, which relies on ``bft_mapc`` raising ``mres_valid`` only in a cycle in
which every consumer's ready is high (the result-stream convention of the
microarchitecture, Map operations).

A config record takes its cycle alone: while ``cfgrec_valid`` is high no other
source is taken, and ``bft_cfg`` flips the epoch in the cycle the record is
accepted. Every record of the new epoch comes from a map operation accepted
after the flip, so it follows the config record in the journal (the
architecture, Ordering, rule 5).

``jrnl_append_count`` is a register that counts appended records. It moves in
the cycle after the handshake that appended the record, so a unit that samples
it one cycle after its result went in sees a count that covers the record.

Journal units
-------------

Each appended record passes one register stage and is then written into the
open unit. Records 0 and 1 share the first beat with the 16-byte header, so
they are held until the unit closes. Every later group of four records fills
one 256-bit beat, and beats leave for DDR as bursts that end at each 4-beat
boundary. When the unit closes, any partial beat goes out zero-filled and the
header beat, which now knows the count, is written last as a one-beat burst.
A unit closes when it holds 510 records, when a config or round-start record
goes in (after that record), or when a force arrives. During the close,
two to three cycles, no record is taken.

The ring has 64 slots. Slot *s* sits at byte address
``(JRNL_BASE + s) << 12``, so the ring takes 256 KiB of DDR. A unit passes
through these states:

.. list-table::
   :header-rows: 1

   * - state
     - left when
   * - open
     - it closes
   * - closed
     - every write burst of the unit has its B response
   * - staged
     - ``bft_alloc`` takes it on jal, in sequence order
   * - issued
     - its latest position from jpos is below ``mj_durable_pos``
   * - retired
     - the slot is free again

jal carries ``ref`` = ``JRNL_BASE + s`` (the DDR unit address), ``id`` = *s*
(ids 0 to 63 are journal units, ids with bit 7 set are reserved for checkpoint
staging) and ``urgent``, which is set when a force is pending on this unit or
a later one. jpos may repeat for a unit that ``bft_alloc`` reissued after a
program failure, and the latest position counts. ``bft_alloc`` must deliver the
new jpos of every reissued unit before ``mj_durable_pos`` passes the failed
position, which its recovery round does by holding the prefix at that position.

Retirement is in sequence order, one unit every two cycles: the tail unit
retires once its position is known and ``mj_durable_pos - pos`` is positive as
a wrapping 32-bit difference. Retiring adds the unit's count to
``jrnl_durable_count``, which is therefore monotonic, wraps at 32 bits, never
passes ``jrnl_append_count`` and always counts whole units.

A record cannot be taken while the open slot is still held by an issued
unit. The collector then holds ``jrnl_mres_ready`` low for record results and
the side readies low.

Ring size
---------

At one host write every 4 cycles a unit fills in 2,040 cycles. ``bft_alloc``
groups map/journal units 16 to a program group, so without a FLUSH a group
takes 32,640 cycles to gather and then about 9,000 cycles to program
(tPROG 8,000 and 16 transfers of 64 cycles), during which five more units
fill. About 21 units are therefore in the ring in steady state (the throughput
test measured 20). The 64 slots cover 130,560 cycles of records at that rate,
which leaves room for a failed program and its reissue and for waits behind
host programs under the map share.

The journal costs 8 bytes per host unit written, plus 16 bytes of header per
510 records, so 8.03 bytes per host unit with full units. Every FLUSH or
commit that finds a partly filled unit closes it early, and that unit still
takes a whole 4 KiB position on NAND.

FLUSH and commit durability
---------------------------

``jforce_host`` is a pulse from ``bft_cmd_in``, sent after it sampled
``jrnl_append_count``. A config record and a round-start record force their own
unit. A force is held until the collector can act on it, and then:

* a record taken in the same cycle carries it, so the unit closes after that
  record;
* with records in the open unit and none taken, the collector closes the
  unit on its own;
* with the open unit empty, the last closed unit becomes the urgent target, or
  nothing happens at all when every closed unit has already retired.

A forced close sets flag bit 0 of the unit header. ``mj_urgent`` is high from
the cycle after the forced unit (or the urgent target) closes until it
retires. ``bft_alloc`` then pads and issues the stream's partial group, and
``bft_sched`` treats queued map/journal groups as urgent. With an idle die and
tPROG 8,000, a FLUSH is durable within 9,424 cycles of the pulse (measured
9,046).

REPLAY
------

``rpl_req_ready`` is high only while the journal is idle: no record in the
open unit, no write outstanding, an empty ring, no checkpoint in progress and
no config record waiting. REPLAY always formats, because root reading and the
rebuild from a root are not built:

#. pulse ``fmt_start`` to ``bft_sbt``,
#. write UNMAPPED (all ones) over the DDR map region, which is
   ``ceil(USER_CAPACITY / 2^20) * 4 MiB`` at ``L2P_BASE << 12``, as 4 KiB
   bursts of 128 beats, with up to four addresses ahead of the data,
#. wait for every B response and for ``fmt_done``,
#. send INVAL_ALL on ``jrnl_map_*`` and wait for its result (client JRNL),
#. reset the journal sequence to 0 and the ring to slot 0, and pulse
   ``rpl_done_valid`` with status OK.

While REPLAY runs, results pass with ready high and make no records, and the
side sources are held. The format writes nothing to NAND, so a reset during it
leaves nothing to undo and the next REPLAY formats again. The append and
durable counts keep counting across a format.

Checkpoint
----------

A CHECKPOINT is accepted when no round is running and REPLAY is not. The unit
appends a CKPT_START record carrying the round number and forces its unit out.
In the cycle after the record's append count is visible it pulses
``ckpt_start_valid`` with ``ckpt_start_count`` set to that count, so the round
start is durable once ``jrnl_durable_count - ckpt_start_count`` is non-negative
as a wrapping difference. When that holds, it pulses ``ckpt_root_valid`` with
``ckpt_root_info`` = ``{UNSUPPORTED, 28'd0}`` (status in bits 31:28, the root
sequence in bits 27:0), because no root is written.

What is not built
-----------------

* The checkpoint round after its start record: the dirty bitmap over 16-page
  map groups, the COPY of dirty pages through ``bft_mapc`` into staging at
  ``CKPT_BASE``, their hand-off on jal, the directory units, the root write on
  jop with alternation between two good candidates, root erase and candidate
  replacement. ``jop_valid`` is tied low and ``jst_ready`` high.
* Rounds started by ``CKPT_LENGTH`` and after REPLAY.
* REPLAY from a root: reading the candidates, loading the directory and the
  map pages, and the journal walk. There are no DDR reads yet
  (``m_ddr_ar_valid`` is tied low).
* The SBT snapshot, which has no port to ``bft_sbt``, and the config snapshot.
* A DDR write error on the journal's port is not reported, because the unit
  has no fatal output.
* ``BFT_JEV_CKPT_DONE`` never pulses.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - reg_jrnl_base, reg_l2p_base
     - in
     - 28
     - ring and map region bases, byte address bits 39:12
   * - reg_user_capacity
     - in
     - 31
     - entries of map space that REPLAY fills
   * - reg_geom_*, reg_ckpt_base, reg_ckpt_length
     - in
     - 
     - not used yet
   * - mres_*
     - in
     - 
     - map result stream
   * - jrnl_mres_ready
     - out
     - 1
     - as described in Records
   * - cfgrec, arec, srec
     - in
     - 64
     - valid/ready record sources
   * - jforce_host
     - in
     - 1
     - FLUSH pulse
   * - jrnl_append_count, jrnl_durable_count
     - out
     - 32
     - records appended, records in durable units
   * - jrnl_map_*
     - out
     - 
     - INVAL_ALL during REPLAY
   * - jal_*
     - out
     - 
     - unit hand-off to bft_alloc
   * - jpos_*, mj_durable_pos
     - in
     - 
     - positions and durable prefix from bft_alloc
   * - mj_urgent
     - out
     - 1
     - a forced unit is not yet durable
   * - jop_*, jst_*
     - 
     - 
     - root operations, not used yet
   * - rpl_req, rpl_done
     - 
     - 
     - REPLAY request and completion
   * - ckpt_req, ckpt_start, ckpt_root
     - 
     - 
     - CHECKPOINT request, round start count, root report
   * - fmt_start, fmt_done
     - 
     - 1
     - SBT format pulse and its completion pulse
   * - m_ddr_*
     - 
     - 
     - DDR client port, writes only
   * - jrnl_events
     - out
     - 4
     - pulses: 0 unit closed, 1 record appended, 2 checkpoint done (never), 3
       REPLAY done

Assertions
----------

``dv/sva/bft_jrnl_check.sv`` is bound to ``bft_jrnl`` and checks:

* valid/ready rules on jal, jrnl_map, the DDR AW and W channels, and on the
  cfgrec, arec, srec, rpl_req and ckpt_req inputs;
* the append count moves by exactly one on each record taken and holds
  otherwise;
* a config record is taken alone and is the next record written;
* the durable count never passes the append count and moves by at most one
  unit's records;
* ring ownership: at most 64 units held, no record taken with the ring full,
  the open slot is the one after the held units, no staging write lands in an
  issued unit, the beat and burst queues never refuse a push;
* jpos names only issued, unretired units.

Testbench
---------

``dv/unit/jrnl/tb_jrnl.cpp`` drives the unit from C++ models: a result stream
with host, WBUF, GC, TRIM, CSR and JRNL results (valid raised only when the
modeled other consumers are ready), side record sources, a DDR model that
stores every written beat and returns B responses after random delays, a
``bft_sbt`` format model, and an allocator/scheduler model. The allocator
groups units (with foreign and pad positions mixed in), issues groups round
robin to dies with random program times, so programs complete out of order,
fails programs at random and then reissues the failed unit and every later
issued unit in order, and computes ``mj_durable_pos`` as the longest prefix of
programmed or passed positions. An independent decoder reads the durable
prefix with the rules of :doc:`formats` and checks every record against the
expected stream, the header sequence and first record number, the forced
flag of partial units, that config and round-start records end their unit,
and that ``jrnl_durable_count`` never runs ahead of the decoded prefix. At
each program completion the model also checks that the unit's ring slot still
holds what was read at issue.

Run it with ``make unit-jrnl``. It builds with ``--assert``,
``--x-assign unique`` and ``--x-initial unique`` and runs with
``+verilator+rand+reset+2``.

.. list-table::
   :header-rows: 1

   * - test
     - what it covers
   * - records_basic
     - random results, no backpressure, final drain
   * - records_random_s11 to s13
     - heavy random traffic, backpressure on every interface, FLUSH at random
   * - program_fail_s21 to s23
     - 8% of programs fail, small groups, reissue in order
   * - config_force
     - config and side records at random; config record last in its forced
       unit; ring-full backpressure
   * - flush_latency
     - FLUSH latency against 9,424 cycles with tPROG 8,000; an empty force with
       everything durable raises no urgency
   * - throughput
     - one map set every 4 cycles for 600,000 cycles with tPROG 8,000 and
       16-unit groups: rate 0.25, result backlog at most 1, 20 units in the
       ring at most
   * - format_1extent, format_2extent, format_empty
     - REPLAY writes UNMAPPED over exactly the capacity region, one fmt_start,
       INVAL_ALL after the fill, then journal traffic from sequence 0
   * - format_cut
     - reset in mid-format, then REPLAY again
   * - reset_mid
     - four resets in mid-traffic, with every source presenting in the first
       cycle after reset; readies and valids low during reset
   * - checkpoint_start
     - three CHECKPOINTs: CKPT_START at the reported count, root report
       UNSUPPORTED
