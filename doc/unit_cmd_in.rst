bft_cmd_in: host front end
==========================

``bft_cmd_in`` takes host commands from ``s_cmd``, gives each one a place in
the 1,024-entry tag table, has it translated by ``bft_cfg``, orders it against
older commands and sends one map operation per unit to ``bft_mapc``. Results,
read status and TRIM and FLUSH completions come back through one merge stage
that writes the completion records on ``m_cpl``. Everything runs at one
command a cycle in the front half and one map operation and one record a
cycle in the back half.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bft_cmd_in``
     - acceptance, decode checks, in-flight vector, translation request,
       table initialisation, event pulses
   * - ``bft_cmd_tracker``
     - translation result (stage R), granule buckets, issuing-tag vector,
       flush filters (stage T)
   * - ``bft_cmd_trim``
     - active-trim table and ``trq``
   * - ``bft_cmd_flush``
     - flush generations, FLUSH completion, ``flush_pad`` and ``jforce_host``
   * - ``bft_cmd_queue``
     - wait queue with per-entry wait flags (one for reads, one for writes)
   * - ``bft_cmd_issue``
     - per-unit LOOKUP and UPDATE issue, slot take, ``host_map`` arbitration
   * - ``bft_cmd_rpool``
     - read pool, result intake, per-die lists, ``hrd`` and ``hrst``
   * - ``bft_cmd_cpl``
     - completion merge, per-tag unit count, ``m_cpl``

Command pipeline
----------------

A READ that waits for nothing reaches ``host_map`` six cycles after its
``s_cmd`` handshake. The stages are:

.. list-table::
   :header-rows: 1

   * - cycle
     - stage
     - work
     - deepest logic
   * - 0
     - A
     - ``s_cmd`` handshake into the acceptance register, with ``cfg_bank``
     - register load
   * - 1
     - D
     - opcode, count, duplicate tag and fatal checks; in-flight bit set;
       tag facts written; queue, error-queue, trim-table and generation
       reservations; ``lba + count - 1``
     - 32-bit add in parallel with a 1,024:1 bit select
   * - 2
     - X
     - ``xlat_valid`` with bank, namespace and LBA range; extent crossing and
       trim piece sizes
     - 21-bit subtract
   * - 3
     - X1
     - wait for the answer
     - none
   * - 4
     - R
     - ``xlat_rsp`` checked; errors queued; granule indices, GMI ranges and
       bucket reads
     - 23-bit compare, bucket address mux
   * - 5
     - T
     - bucket tags with bypass, issuing-tag check, trim overlap, flush
       filters; bucket, filter and issuing writes; queue push or trim arm
     - 31-bit compares against eight trim ranges
   * - 6
     - issue
     - the queue head drives ``host_map`` directly for its first unit
     - 2:1 mux

Once a command is past D nothing stalls until its wait queue, because
``bft_cfg`` answers exactly two cycles after the request with no
backpressure. D therefore only lets a command go when its queue (or the error
queue, for anything that might still fail translation) has room for every
command already between D and T. Acceptance stalls only on those
reservations, on a TRIM that finds fewer than two free trim entries and on a
FLUSH that finds no free generation.

Acceptance and errors
---------------------

``s_cmd_ready`` is low in reset, for the 1,024 cycles after reset that the
unit-count table and the read-pool free list need to initialise, and while
``cfg_io_enable`` is low (the top level connects it to ``cfg_host_enable``
of ``bft_cfg``, which is also low while USER_CAPACITY breaks the capacity
rule). It is also low for a READ or a WRITE on ``s_cmd`` unless its queue
had room, in the previous cycle, for it behind every command of its kind in
the queue, in the reservations and in stage A. A WRITE that pacing holds,
and a READ queued behind one on the same granule, therefore wait on
``s_cmd`` and not in stage A, where after a flip they would hold
``xlat_old_wait`` high and keep ``bft_cfg`` from copying the bank, which
delays the next commit by as long as pacing lasts. The only combinational
path from ``s_cmd_data`` to ``s_cmd_ready`` is this opcode compare. A TRIM
or FLUSH can still wait in stage A for a trim entry or a flush generation. Decode picks the first matching status in this
order, and every command that fails gets one DONE record with that status and
changes no state.

.. list-table::
   :header-rows: 1

   * - status
     - when
     - found in
   * - DUP_TAG
     - the tag is in flight; the command in flight is untouched
     - D
   * - FATAL
     - ``mapc_fatal`` is high
     - D
   * - BAD_OPCODE
     - opcode is not READ, WRITE, TRIM or FLUSH
     - D
   * - WRITE_PROTECT
     - WRITE or TRIM while ``cfg_write_protect`` is high
     - D
   * - BAD_COUNT
     - READ or WRITE of more than 256 units
     - D
   * - LBA_RANGE
     - ``lba + count - 1`` passes 2^32 - 1
     - D, reported at R
   * - NS_INACTIVE, LBA_RANGE
     - ``bft_cfg`` answer for the bank taken at the handshake
     - R

A tag is in flight from its handshake until its final record is generated: the
DONE of a WRITE, TRIM, FLUSH or error, or the LAST unit record of a READ. A
DUP_TAG record does not end anything. FLUSH ignores namespace, LBA and count,
and a TRIM takes 1 to 65,536 units.

Ordering
--------

**Granule buckets (rule 1).** GMI space is cut into 256-unit granules. A READ
or WRITE touches at most two granules, and when it touches two they differ in
bit 0 of the granule number (either neighbours or the last and first granule
of two extents). We use that bit as the bank select of two 2,048 x 10-bit
1R1W RAMs, so both buckets are read in R and written in T in the same cycle.
The bucket index inside a bank is ``g[11:1] ^ g[22:12]``. A bucket holds the
tag of the last READ or WRITE that touched it. A bypass from the command
in T covers the one-cycle gap between the read and the write of the RAMs.

A command depends on the tag in its bucket only if that tag is still issuing
(a 1,024-bit vector, set in T and cleared when ``bft_mapc`` accepts the last
map operation of the command) and sits in the other queue. Commands of the
same kind already leave in order from their own queue. An issuing tag found in
a bucket always belongs to an older command, even if the bucket is stale, so a
collision only adds a wait. The wait flag in the queue entry is cleared by the
finish broadcast for that tag, which every entry watches every cycle, so a tag
cannot finish and be reused unseen.

**Active-trim table (rule 2).** A TRIM takes two of the eight entries at D and
gives one back at R if its range stays inside one extent. A crossing TRIM keeps
both entries, and each entry holds one contiguous GMI range that is sent as
its own ``trq`` request and comes back with its own ``trdone``. When armed in T,
an entry records how many READ and WRITE commands had entered each queue so
far. It may go to ``trq`` once the finish count of each queue has reached that
number (every older command has had its last map operation accepted) and the
older flush generations it waits for are complete. A READ or WRITE in T waits
for every armed entry whose range overlaps one of its pieces, until that
entry's ``trdone``. The TRIM's DONE is posted when all its entries are done.

**Flush generations (rules 3 and 4).** FLUSH takes the next of four
generations at D. The new generation becomes current, and the FLUSH waits for
the generation it closed. Each open generation has a 1,024-bit filter of the
granules its WRITEs touched, indexed by the 12-bit bucket hash folded to 10
bits (``h[9:0] ^ h[11:10]``). The fold keeps the four filters small enough for
flops that clear in one cycle, and a fold collision only makes a WRITE wait
for a FLUSH it did not need. A WRITE in T waits for
every other open generation with a pending FLUSH whose filter has one of its
granules. A TRIM cannot check up to 257 granules in one cycle, so it waits for
every other pending generation that has any write. Trims are left out of the
filters because rule 2 already orders them against later commands and their
journal records come first.

FLUSHes complete in order. For the oldest pending generation:

1. When its last WRITE is acknowledged, ``flush_pad`` pulses, and it pulses
   again every 1,024 cycles until the FLUSH completes.
2. When it has no WRITE or TRIM in flight and ``wbuf_gen_busy`` is clear for
   it, we wait one more cycle (``bft_wbuf`` and ``bft_jrnl`` register the effect
   of one result in the same cycle), sample ``jrnl_append_count`` and pulse
   ``jforce_host``.
3. When ``jrnl_durable_count`` minus the sample is not negative, the FLUSH
   posts DONE with OK, its filter clears and its waiters are released.

Unit issue
----------

The read queue and the write queue hold eight entries each. Only the head of
each queue issues, and only once its wait flags are clear.

A READ unit needs a reserved read-pool entry. The LOOKUP carries the pool index
in its context, and the pool entry records tag, unit and destination handle
(``buf + unit``). A WRITE unit takes a slot on ``wslot`` while ``pace_allow``
is high, announces it on ``wsinit`` the next cycle and queues its UPDATE with
``BUFRES(slot)``. The UPDATE is never presented before its ``wsinit``.
``pace_wait`` is high while a unit would take its slot but for ``pace_allow``,
and PACE_STALLS counts those cycles.

.. list-table::
   :header-rows: 1

   * - op
     - ``host_map_ctx``
     - ``host_map_value``
   * - LOOKUP
     - ``{14'b0, pool index}``
     - 0
   * - UPDATE
     - ``{1'b0, 1'b1, tag, slot}``
     - ``BUFRES(slot)``

Bit 23 is always clear. ``host_map`` alternates between the two sides, and a
presented operation stays until it is accepted. The GMI of the next unit is
the previous one plus one, or the first unit of the last extent after the
last unit of the first.

Read pool and dispatch
----------------------

The pool has 1,024 entries. Free entries sit in two RAM free lists, one
refilled by LOOKUP results and one by read status, because both can free an
entry in the same cycle and neither may wait for the other. A four-entry
prefetch takes from the two lists in turn. Every read LOOKUP holds an entry,
so its result is always absorbed and never stalls the result stream. The LOOKUP result decides the outcome:

.. list-table::
   :header-rows: 1

   * - map value
     - outcome
   * - UNMAPPED
     - ZERO record, entry freed
   * - BUFRES(s)
     - HIT record with the handle of slot s (read on ``whrd``), entry freed
   * - LOST or another special value
     - MEDIA record, entry freed
   * - NAND PUA
     - entry appended to the list of the PUA's die

Each die has a linked list (head, tail and count in flops, links in a RAM).
A round-robin choice among dies with a waiting read and ``hrd_space`` set
names one die (stage S0), and the next cycle pops the head of its list and
reads the entry (stage S1), so a full die never blocks another. The arbiter
and the head multiplexer sit in different cycles to meet the clock. A die is
left out of the choice while it is in S1, while its read waits on ``hrd``
and until its list head has been reloaded from the link RAM, because
``hrd_space`` is a credit for one read and drops only once that read has been
taken. The pool as a whole can give one read a cycle.
``hrd_opid`` is ``{HOST_READ, pool index}``. A popped read is presented on
``hrd`` the next cycle and, like any valid, stays until it is taken. Its die
keeps its credit until then, so the read never waits for space. The
``hrst`` status makes a NAND record (OK) or a MEDIA record (anything else) and
frees the entry.

Read fence
----------

``bft_gc`` must not erase a victim while a host read translated to it has not
yet reached its die queue (ordering rule 6 of the architecture). It pulses
``rfence_req`` and waits for ``rfence_done``, which is pulsed once every NAND
read whose LOOKUP result was taken before the request has moved on ``hrd``.
Reads with a ZERO, HIT or MEDIA outcome never go to a die queue and are not
waited for. A read taken in the same cycle as the request may be waited for.

Every NAND read joins one of four fence generations when it is appended to its
die list, and a counter per generation counts the reads that have not yet
moved on ``hrd``. The generation travels with the list link, so the head of
every list knows it. A request closes the open generation one cycle later
(after the read taken in the request's own cycle has been counted), and the
closed generations retire in order, each with one ``rfence_done`` pulse, once
their counter is zero. With no read waiting, ``rfence_done`` follows
``rfence_req`` by four cycles (``read_fence`` test).

Every ``rfence_done`` is also a ``jforce_host`` pulse. The erase that waits
for the fence next waits for the journal to be durable up to the position it
took, and with host writes paused nothing else would close the open journal
unit.

Requests may overlap, and each gets its own pulse, in request order. Up to
three generations can be closed at once. Later requests wait in a counter and
close a generation as soon as one retires, which makes them wait for more reads
but never fewer. At most 16 requests may be outstanding.

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - meaning
   * - ``rfence_req``
     - in
     - pulse, one request
   * - ``rfence_done``
     - out
     - pulse, the oldest outstanding request is complete

Completion merge
----------------

Five sources feed the merge in round robin: the result queue (read outcomes,
WRITE acknowledgements and buffer releases, in result-stream order), the read
status queue, the error queue, finished TRIMs and finished FLUSHes. Stage E0
reads the tag's unit count and its ``last`` and generation, stage E1 compares,
writes the count back (or zero after the last unit) and builds the record. A
bypass covers back-to-back events of one tag.

.. list-table::
   :header-rows: 1

   * - record
     - fields
   * - DONE
     - status, opcode, tag; for WRITE, TRIM, FLUSH and every error
   * - UNIT
     - outcome (NAND, HIT, ZERO, MEDIA) in the status field, LAST, opcode
       READ, tag, unit, handle. HIT carries the slot's buffer handle, the
       others the destination handle
   * - RELEASE
     - handle of the slot, for every WBUF CAS result with ``ctx[23]`` clear

A READ has no DONE. Its last record in ``m_cpl`` order carries LAST. A WRITE
posts DONE with its last UPDATE result. HIT and RELEASE records both come from
the result queue in stream order, so a HIT always precedes the release of its
buffer. ``cmd_mres_ready`` is high while the result queue has room for the two
results already in the intake stages, and does not look at ``mres_valid``.

Storage
-------

.. list-table::
   :header-rows: 1

   * - table
     - size
     - kind
   * - granule buckets
     - 2 x 2,048 x 10
     - 1R1W RAM
   * - unit count per tag
     - 1,024 x 8
     - 1R1W RAM, cleared at init
   * - tag facts (last unit, generation)
     - 1,024 x 10
     - 1R1W RAM
   * - read-pool free lists
     - 2 x 1,024 x 10
     - 1R1W RAM, the first filled at init
   * - pool owner (two copies, results and status)
     - 2 x 1,024 x 50
     - 1R1W RAM
   * - pool NAND address and handle
     - 1,024 x 64
     - 1R1W RAM
   * - die list links with fence generation
     - 1,024 x 12
     - 1R1W RAM
   * - in-flight, issuing and queue-kind vectors
     - 3 x 1,024 bits
     - flops
   * - flush filters
     - 4 x 1,024 bits
     - flops, cleared in one cycle
   * - die list heads, tails and counts
     - 64 x 33 bits
     - flops, one register set per die
   * - fence generation counters
     - 4 x 11 bits
     - flops

Event pulses
------------

.. list-table::
   :header-rows: 1

   * - bit
     - pulse
   * - READ, WRITE, TRIM, FLUSH
     - a command of that kind passed decode
   * - UNIT_READ
     - a READ unit record was generated
   * - UNIT_WRITTEN
     - a WRITE UPDATE result was counted
   * - ERROR
     - a DONE with a status other than OK, DUP_TAG included
   * - DUP_TAG
     - a DUP_TAG record was generated

What the unit expects from its neighbours
-----------------------------------------

- ``bft_cfg`` answers every ``xlat_valid`` exactly two cycles later, and keeps
  the old bank's tables after an epoch flip while ``xlat_old_wait`` is high.
  We hold that level while a command accepted with the old bank sits in stage A
  or in its translation request, so a decode stall across a flip still gets
  the old configuration.
- ``bft_mapc`` asserts ``mres_valid`` only in a cycle where the result moves,
  that is when every consumer's ready is high. The front end has no other
  way to tell that a result was taken.
- ``bft_wbuf`` answers ``whrd`` in the next cycle and accepts ``wsinit`` in the
  same cycle as the UPDATE of that slot.
- ``bft_trim`` returns one ``trdone`` per ``trq`` request, with its id.

Verification
------------

The unit testbench (``dv/unit/cmd_in``, ``make unit-cmd_in``) runs the RTL in
Verilator with the bound checkers and random initial state against models of
``bft_cfg``, ``bft_mapc`` (results computed at acceptance, random latency, out
of order across segments, foreign results mixed in), ``bft_wbuf`` (slots,
groups of four flipped after a delay or on ``flush_pad``), ``bft_sched``,
``bft_trim`` (unmap applied at acceptance or at ``trdone``, at random) and the
journal counters. A reference model applies every command to a host-visible
map in acceptance order and predicts each status and each read outcome. The
testbench also checks rules 2 and 3 directly on the map model: a TRIM on
``trq`` with an older WRITE still issuing fails, and so does a WRITE or TRIM
that replaces an older-generation unit that is not yet durable. A FLUSH must
see ``flush_pad`` within 100 cycles of its older WRITEs being acknowledged,
and its DONE must find every older unit flipped with its journal record
durable and every older TRIM finished. The error test also runs WRITE, TRIM,
READ and FLUSH with ``cfg_write_protect`` high, and paced_write_flip holds
pacing off while 24 WRITEs and 24 READs of the same LBAs arrive, flips the
bank, and requires
``xlat_old_wait`` to stay low from eight cycles after the flip.

Measured on the testbench with a 12-cycle map model and no other stalls:

.. list-table::
   :header-rows: 1

   * - measurement
     - result
   * - ``s_cmd`` handshake to LOOKUP request, idle unit
     - 6 cycles
   * - same-granule sequential 4 KiB WRITEs, QD 64
     - 0.53 accepted per cycle, 1.96 cycles per translated command
   * - same-granule sequential 4 KiB READs, QD 64
     - 0.78 accepted per cycle, 1.34 cycles per translated command
   * - alternating WRITE and READ of one granule, QD 64
     - 0.67 accepted per cycle, 1.51 cycles per translated command

The WRITE stream is limited by ``m_cpl``: each 4 KiB WRITE makes a DONE and
a RELEASE record.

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
   * - ``bft_cmd_rpool.v``
     - 637
     - 229
   * - ``bft_cmd_in.v``
     - 825
     - 139
