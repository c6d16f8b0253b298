bft_jrnl
========

``bft_jrnl`` turns map changes into 64-bit journal records, packs them into
4 KiB journal units (:doc:`formats`), stages the units in a DDR ring and hands
them to ``bft_alloc`` for the map/journal stream. A unit stays in the ring
until its stream position is durable, and ``jrnl_durable_count`` counts the
records of the durable units that a replay walk from the newest root reaches,
which is what FLUSH, config commits and GC erases wait on.
Checkpoint rounds copy the map pages dirtied since the previous round onto the
same stream, with a directory, snapshots and a root on one of four root
candidates. REPLAY rebuilds the map, the superblock table and the
configuration from the newest root and the journal behind it, or formats when
no valid root exists, and in both cases writes a root before it completes.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - bft_jrnl_collect
     - record selection, append count, unit assembly, DDR staging writes
   * - bft_jrnl_units
     - ring bookkeeping, hand-off on jal, positions, durable counts, urgency
   * - bft_jrnl_reach
     - reach of the replay walk: superblock entries that no NEXT_MAP_SB
       names, the hold of ``jrnl_durable_count`` and the round it asks for
   * - bft_jrnl_restore
     - the REPLAY modules below, their NAND reads on jop, DDR reads and
       fills, and the extents seen by the load and the walk
   * - bft_jrnl_replay
     - REPLAY control: root search, format or rebuild, write-back, journal
       restart and the closing round
   * - bft_jrnl_rpl_roots
     - root search over the four candidates
   * - bft_jrnl_rpl_load
     - index, directory and map page load, UNMAPPED fills of the rest
   * - bft_jrnl_rpl_snap
     - SBT and config snapshot load, superblock records, superblock sweep
   * - bft_jrnl_rpl_walk
     - journal walk in stripe order and record application
   * - bft_jrnl_rpl_scan
     - valid-count rebuild over the map region
   * - bft_jrnl_rpl_p2l
     - P2L rebuild: choice of the rebuilt superblocks, area fills, GMI
       writes into the areas and the list of rebuilt superblocks
   * - bft_jrnl_fill
     - UNMAPPED fill of a run of DDR pages, for the format and for
       ``bft_cfg``'s map page fills
   * - bft_jrnl_ckpt
     - round control, triggers, rule 7, checkpoint DDR writes
   * - bft_jrnl_ckpt_dirty
     - dirty bitmap of map page groups (RAM), marks, scan, format clear
   * - bft_jrnl_ckpt_full
     - marks of every group that the live directory names, before a full
       round, or of the groups with a page in one superblock, before a
       reclaim
   * - bft_jrnl_reclaim
     - queue of closed map/journal superblocks, reclaim request and release
   * - bft_jrnl_ckpt_pages
     - bitmap scan, COPY operations, staging groups
   * - bft_jrnl_ckpt_ring
     - checkpoint units on jal, positions, retirement, directory and index
       writes
   * - bft_jrnl_ckpt_snap
     - SBT and config snapshot reads and their staging writes
   * - bft_jrnl_ckpt_root
     - root candidates, root header and CRC, root program and erase on jop
   * - bft_jrnl_ddr_wr
     - DDR write share of the journal, the checkpoint, the fill engine and
       the P2L rebuild
   * - bft_jrnl_sumw_seq
     - summary passes of REPLAY, die drains and reclaims, and the rewrites
       that ``bft_alloc`` asks for
   * - bft_jrnl_sumw
     - the summary writer: reads, runs on jal, acceptance, address sets and
       SUMMARY_SET records. The positions of a summary come from the shared
       placement walk ``bft_sb_walk``, which ``bft_gc_walk`` uses too
   * - bft_jrnl
     - the modules above, the fill request mux, the jal, jop, map and DDR
       read muxes and the events

Records
-------

At most one record is appended a cycle. The sources, in priority order, are:

.. list-table::
   :header-rows: 1

   * - source
     - record
   * - cfgrec (bft_cfg)
     - the CONFIG record, taken as it comes
   * - checkpoint round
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

Every map set and trim record also marks its map page group dirty (see
`Dirty bitmap`_). The mark queue has 8 entries, and while it is full the
collector holds ``jrnl_mres_ready`` low for record results. The queue drains
at one row every three cycles or better, far above the record rate that NAND
programs can sustain, so the tests never see that stall.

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
(ids 0 to 63 are journal units, ids 0x80 to 0xFF are checkpoint units) and
``urgent``, which is set when a force is pending on this unit or
a later one. jpos may repeat for a unit that ``bft_alloc`` reissued after a
program failure, and the latest position counts. ``bft_alloc`` must deliver the
new jpos of every reissued unit before ``mj_durable_pos`` passes the failed
position, which its recovery round does by holding the prefix at that position.

Retirement is in sequence order, one unit every two cycles: the tail unit
retires once its position is known and ``mj_durable_pos - pos`` is positive as
a wrapping 32-bit difference. Retiring adds the unit's count to the ring's
durable count, which is therefore monotonic, wraps at 32 bits, never passes
``jrnl_append_count`` and always counts whole units. ``jrnl_durable_count``
follows it a cycle later, except while the stream is held (see `Reach of the
replay walk`_).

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
``jrnl_append_count``. A config record, a round-start record and a
NEXT_MAP_SB record force their own unit. The last one is forced so that
``bft_alloc`` places its unit while the stream is still in the superblock
that the record leaves. A force is held until the collector can act on it, and then:

* a record taken in the same cycle carries it, so the unit closes after that
  record;
* with records in the open unit and none taken, the collector closes the
  unit on its own;
* with the open unit empty, the last closed unit becomes the urgent target, or
  nothing happens at all when every closed unit has already retired.

A forced close sets flag bit 0 of the unit header. ``mj_urgent`` is high from
the cycle after the forced unit (or the urgent target) closes until it
retires, and ``bft_sched`` treats queued map/journal groups as urgent while it
is high. ``mj_pad`` goes to the ``mj_urgent`` input of ``bft_alloc``, which
pads and issues the stream's partial group while it is high. It is high only
until the urgent target has its position, because the target is then in an
issued group, and padding the group of every later unit while the target
programs would spend a whole program group on each unit. During a round the
checkpoint pages arrive one by one, so most of the stream would be padding.
With an idle die and tPROG 8,000, a FLUSH is durable within 9,424 cycles of
the pulse (measured 9,048).

Reach of the replay walk
------------------------

REPLAY walks the map/journal stream from the CKPT_START of the newest root,
and it leaves a superblock only for the one that a NEXT_MAP_SB record inside
it names (:doc:`formats`, Journal unit). So a unit can be durable on NAND and
still out of the walk's reach. That is the case once the stream enters a
superblock Y that no NEXT_MAP_SB programmed in the superblock before it, X,
names: every block of X failed before the stream was half way through it, X
filled before its successor could be taken, or the unit that holds
NEXT_MAP_SB(Y), or its copy after a failed program, was placed in Y itself.
FLUSH must not count such units, so ``bft_jrnl_reach`` watches the stream and
holds ``jrnl_durable_count`` back while they exist.

It keeps the last four NEXT_MAP_SB records in a ring of tags: the superblock
named, the ring slot of the unit that took the record and, from jpos, the
superblock in which that unit was last placed. A tag is good when its unit
retires in a superblock other than the one it names. An entry is a jpos whose
superblock differs from that of the jpos before. The entry is

* safe when a good tag names the new superblock,
* waiting when a tag names it whose unit has not retired yet, and
* lost otherwise, and also when the tag it waits on turns out bad, is taken
  by a newer record or is dropped at a journal restart.

Units retire in sequence order, and their latest positions rise with the
sequence, so a unit that lies before the entry retires before any unit at or
past it. A waiting entry therefore holds nothing back unless it is about to be
lost. The first entry after reset is not judged, and no entry is judged before
REPLAY has started the journal of this life, because nothing waits for the
count before REPLAY completes and REPLAY's own round starts after that point.

The hold position is the position of the oldest entry that waits or is lost.
``jrnl_durable_count`` follows the ring's durable count a cycle later while the
last retired unit lies below that position, and stands still otherwise. A
lost entry takes the number of the round that starts next and asks for a
round, which starts as soon as no round runs. The first root written by a
round with that number or a later one ends the hold of every entry lost so
far, because the round's CKPT_START unit lies past them and its checkpoint
covers everything before. A round that was already running when the entry was
seen does not count. While the last round ended without a root, no round is
asked for, since it would fail the same way, but a CHECKPOINT or the length
trigger still runs one.

The ring retires as usual during a hold, so records keep coming and the round
finishes, and rule 7 uses the ring's count. What waits is everything that
waits for ``jrnl_durable_count``: FLUSH completions, config completions, the
first completion of CHECKPOINT and GC erases, so no victim is erased while the
map records that moved its data are out of reach. A hold lasts the rest of any
round that runs, one more round and the few cycles that a waiting entry needs
to be judged. Pads keep the round's pages from waiting for the partial-group
timeout meanwhile. In the mjlost_journal test (two dies of one plane, quick
NAND timing) the FLUSHes after the failures waited about 40,000 cycles, of
which the round's snapshot reads, one table entry at a time, took 29,000
while no NAND operation ran.

For example, take 2 dies of one plane with 16 pages, and superblock 4 as the
open map/journal superblock. Program failures take both blocks of 4 at pages 3
and 4, so ``bft_alloc`` closes 4 and opens 6 lazily, with SB_OPEN(6) and no
NEXT_MAP_SB(6). The copies of the failed journal units are the first units
placed in 6, at position 310 say. Their jpos makes the entry into 6 lost, the
hold starts at 310, and a round starts at once with its CKPT_START in 6.
FLUSHes that come meanwhile complete once that round's root is programmed. A
power cut before that replays from the older root, whose walk ends in 4, and
loses nothing that was reported durable.

Checkpoint rounds
-----------------

A round starts on one of these triggers, checked in this order when no round
runs: the end of a REPLAY format, a CHECKPOINT request (``ckpt_req``), and
then, with the same priority, the journal length, a reclaim (see
`Map/journal reclaim`_) and a lost superblock entry (see `Reach of the replay
walk`_). The length trigger fires when ``CKPT_LENGTH`` is not zero and at
least that many records were appended since the CKPT_START of the round that
wrote the last root. A CHECKPOINT that arrives during a round waits until the
round ends, so its own round starts after the request. Only a round started
by CHECKPOINT pulses ``ckpt_start_valid`` and ``ckpt_root_valid``.

A round runs these steps:

#. Append CKPT_START (forced out, like a config record), with the superblock
   of the latest NEXT_MAP_SB record, and note its ring slot, its unit
   sequence, its append count and the PUA of its unit. ``ckpt_start_valid`` pulses
   with that count, which bft_cfg uses for the first completion.
#. Start the snapshot reads and prepare the root target (an erase if the
   target block is full or in an unknown state, see `Roots`_).
#. Wait until every mark queued before CKPT_START is in the bitmap, then scan
   the bitmap over the covered extents, ``ceil(USER_CAPACITY / 2^20) + 32``
   rows at most 2,048 (:doc:`formats`, Root page). Each namespace can end in
   a partial extent, so the next one may lie above the capacity's count.
#. For each dirty group, take a free staging group of 16 DDR pages and send
   256 COPY operations on ``jrnl_map_*`` (op COPY, gmi = segment base,
   value = DDR unit address of the page in staging). ``bft_mapc`` writes each
   segment with every BUFRES(s) replaced by slot s's previous value and
   answers with a JRNL COPY result once the write is done.
#. When all 256 COPY results of a group are back, hand its 16 pages to
   ``bft_alloc`` on jal in page order. Results are counted per staging group
   by the map group in ``mres_gmi``, because a COPY that misses waits for its
   read while later COPYs pass it, so a running total would hand a group over
   while one of its segments is still on its way to staging.
#. When the last COPY result and the last snapshot answer are in, sample
   ``jrnl_append_count`` as the capture mark and force the open journal unit.
#. As checkpoint units become durable they retire in hand-off order. A
   retiring map page writes its PUA into the directory in DDR (a 32-byte beat
   for every eight pages). After the last group of an extent retires and its
   directory beats are acknowledged, the directory unit of that extent goes
   on jal, and when it retires its PUA goes into the index with a 4-byte
   strobed write.
#. Once the snapshot beats are acknowledged, the snapshot units go on jal:
   SBT units 0 and 1, config units 0 and 1, then SBT unit 2 and the bad-map
   units up to the last one that the geometry uses (SBT units 3 to 10 at
   1,024 superblocks, unit 3 alone up to 128). The rows are read on
   ``bsnap`` one a beat after the summary addresses, and rows past the
   geometry are written as zero without a read.
#. With every map page, directory unit and snapshot unit retired, hand both
   index units to jal and wait until they retire.
#. Stage the root (below), and program it once the ring's durable count has
   reached the capture mark (the architecture, Ordering, rule 7).
#. On the program status, record the CKPT_START count for the length
   trigger. ``BFT_JEV_CKPT_DONE`` pulses for every root written. A round
   started by CHECKPOINT then pulses ``ckpt_root_valid`` with
   ``ckpt_root_info`` = ``{status[31:28], root sequence[27:0]}``, two cycles
   after ``jrnl_durable_count`` has reached its CKPT_START count. This is at
   once when nothing was held, and it keeps the root's completion behind the
   first completion of the CHECKPOINT when this root ends a hold.

Records appended during a round are replayed on top of the pages the round
wrote, so a page copied at any point after CKPT_START is consistent with its
root. A record that dirties a group after its scan sets the bit again for the
next round.

The checkpoint units are bounded by a 128-entry ring (ids 0x80 to 0xFF) and
four staging groups (64 pages, 256 KiB), so at most 64 map pages wait on the
map/journal stream at a time. ``bft_sched`` applies its map share register to
those groups, so host programs keep going during a round. A staging page,
directory or index page changes only after the unit handed over from it is
durable. ``bft_alloc`` may reissue a checkpoint unit after a program failure,
and the latest jpos counts, as for journal units.

The formats of every unit and the layout of the checkpoint area in DDR are in
:doc:`formats`.

Full rounds
^^^^^^^^^^^

An ordinary round writes only the groups dirtied since the previous one, so a
root can name map pages that lie in any older map/journal superblock. A die
drain needs every live checkpoint page off the retired die, so ``bft_wl``
asks for a full round on ``wl_ckpt_req`` with the die in ``wl_ckpt_die``.
Once no round and no REPLAY runs, ``bft_jrnl_ckpt_full`` reads the live index
word of every covered extent and, for an extent with a directory unit, its
directory two beats (one group) at a time, and marks every group that names a
page. The marks enter the mark queue in cycles where the collector has none.
Then two rounds run. The first rewrites every marked group and so every named
page, and the second moves the older root as well. Neither root goes to a
candidate on the requested die or on a die set in ``root_retired``.
``wl_ckpt_done`` pulses on the second root, or on a first root that failed,
with ``wl_ckpt_fail`` set in that case. The request is held until done and
then dropped for at least one cycle. No test drives a full round yet, neither
the unit testbench nor a top-level test. The marking walk and the two rounds
are shared with the reclaim below, which the mj_reclaim test drives.

The DDR pages that the full-round walk reads and the root staging page of the
root search are sums of ``CKPT_BASE`` and a fixed offset. We keep them in
registers, so that no add sits on the DDR read address or on ``jop_ref``. A
write to ``CKPT_BASE`` reaches them one cycle later than the other users of
the register.

Map/journal reclaim
^^^^^^^^^^^^^^^^^^^

Every superblock that the map/journal stream fills is closed by ``bft_alloc``
as a map/journal superblock, which ``bft_sbt`` keeps in state MAPJ, outside
the victim index, because roots and the journal may still need it. We reclaim
these superblocks in normal operation, oldest first, so that the stream does
not eat the free pool. ``bft_jrnl_reclaim`` watches the closes on their way to
``bft_sbt`` (``mjc_valid`` with ``mjc_mj`` set) and keeps the superblocks in
close order in a 32-entry queue. While more than ``MJ_RECLAIM`` of them are
not yet being reclaimed, it asks for a marking walk of the oldest such one, X.

The walk starts when no REPLAY, no drain request and no other walk is running
(a drain goes first). It may overlap a round. It is the marking walk of a full
round with a different mark condition: a group is marked when one of its 16
directory words has block field X (``pua[23:14]``) and a page field other than
4,095, and group 0 of an extent is marked as well when the extent's index word
(its directory unit) lies in X, so the round writes that directory unit again.
When the walk ends, X takes a stamp, the number of rounds started so far (one
more if a round starts in that very cycle). X is released once two rounds
started after the walk have written their roots. Any round counts, whether a
CHECKPOINT, a length-triggered round or a drain round, so a CHECKPOINT stream
from firmware does the reclaim work and never delays it. While a walked
superblock waits and no CHECKPOINT is pending, the unit starts rounds of its
own. These are ordinary rounds: no config completion, ``BFT_JEV_CKPT_DONE`` on
each root, and the length trigger counts from their CKPT_START.

The walk of the next superblock starts as soon as the previous walk ends, so
with rounds back to back each reclaim costs about one round. When the head of
the queue has two roots after its walk, it leaves the queue and goes to
``bft_sbt`` on ``mjrel``, which makes it CLOSED with count 0, and GC erases
it. A round that ends without a root (FATAL) drops every walk, and the walks
start over from the head. REPLAY empties the queue when its request is taken,
because its closing round rewrites every checkpointed page and ``bft_sbt``
loads every MAPJ superblock as CLOSED anyway. A close that finds the queue full
is dropped, and that superblock stays MAPJ until the next REPLAY.

A superblock that lost every block comes with ``mjc_dead`` set (``bft_alloc``
closes it as described in :doc:`unit_alloc`, "Summary units"). It is
reclaimed whatever ``MJ_RECLAIM`` says, together with the entries ahead of it
in the queue, and its release carries ``mjrel_dead``. ``bft_sbt`` then queues
it for priority GC, whose erase finds no good block and retires it, so it
leaves the pool as the capacity rule of :doc:`interface` counts a superblock
with no good block. The round that the stream's lost entry asks for waits
until the walk of such a superblock has been taken, so that this round counts
for the reclaim too. On the small geometry the walk takes a few thousand
cycles.

The rule that verification checks is this: with I/O enabled, the host idle
and CHECKPOINT rounds running, the number of superblocks in state MAPJ falls
to at most ``MJ_RECLAIM``, and a power cut at any point followed by REPLAY
recovers every flushed write. The count falls by about one per round, and the
rounds themselves fill the stream only slowly (a round writes its dirty
groups, two index units, four snapshot units and its journal).

For example, with ``MJ_RECLAIM`` = 2 and MAPJ superblocks 5, 9 and 12 closed
in that order, superblock 5 is reclaimed. If only extent 3 has pages in 5, in
groups 7 and 40, and the directory unit of extent 0 also sits in 5, the walk
marks groups 7 and 40 of extent 3 and group 0 of extent 0. Say the walk ends
while round 20 runs, so 5 takes stamp 20. Round 21, a CHECKPOINT, writes those
48 pages, the directory units of extents 0 and 3 and both index units, and
once the root of round 22 is written, 5 goes to ``bft_sbt``.

Why it is safe. REPLAY needs, from the root it takes, the root's CKPT_START
unit and the journal that the walk reads from it, the index units, the
directory units and map pages that they name, and the snapshot units. The
walk only moves forward, from the superblock of the CKPT_START unit to the
successors named by NEXT_MAP_SB. Until the release X is untouched, so a cut
before it leaves REPLAY everything it needs, whichever root it takes.
The first counted round starts after X closed, so its CKPT_START unit, its
journal and every unit it writes lie in later superblocks. A directory word
only leaves X, when a round rewrites its page, and never enters it again, so
every word that still names X when the first round writes its directory units
already named X when the walk read it. Its group was marked, and either this
round or a round that ran during the walk rewrote it. The same holds for the
directory units through the group 0 marks, and every round writes both index
units and both snapshots. The first root therefore names nothing in X, and
neither does the second. Once the second root is written, REPLAY takes it or
a later root, and the older of the two valid roots on the candidates is the
first reclaim root, so even a REPLAY that falls back to the older root needs
nothing in X. GC erases X only after that.

Dirty bitmap
------------

The bitmap holds one bit per map page group, 64 groups (one extent) per row
of a 2,048 x 64-bit one-port RAM, 131,072 bits for the full map space. A mark
goes through an 8-entry queue into a merge register that collects the marks
of one row. The merge register is then written with a read-modify-write (two
RAM cycles), and marks to the same row that arrive meanwhile wait. The scan
reads a row and writes it back as zero in two RAM cycles, so no mark can fall
between the read and the clear, and it alternates with the merges when both
want the RAM. A format clears every row, one a cycle, before REPLAY
continues.

Roots
-----

The root candidates are block 0 of plane 0 on dies 0 to 3 (dies at or above
``GEOM_DIES`` are never used). The unit keeps, per candidate, whether it is
good, whether its block is known to be erased and its next free page, plus
which candidate holds the newest root.

* The target of a round is the lowest good candidate that does not hold the
  newest root, so roots alternate between the two lowest good candidates. With
  a single good candidate left, the root goes to the next page of that same
  block. A candidate on a retired die (``root_retired``, or the die of a full
  round request) is never a target, but a root that it already holds still
  counts for the erase rule, because the retired die can still be read.
* A target whose block is full, or whose state is unknown, is erased first.
  An erase is issued only while no root was written since the format or
  another good candidate holds the newest root.
* A failed program or erase marks the candidate bad, and the next good
  candidate becomes the target.
* When no good candidate can take the root, the round ends with status
  FATAL.

The root is staged at ``CKPT_BASE + 68`` to ``+ 71``: the 64-byte header and
its CRC (computed over 16 words, one a cycle) are written as three beats into
each of the four units, so every unit is a copy. The third beat carries only
the CRC in its low word, and the rest of it is zero. The program goes on jop as
kind PROGRAM, ``pua`` = die, plane 0, block 0, next page, unit 0, ``pmask``
= 4'b0001, ``ref`` = ``CKPT_BASE + 68``, op id ``{JRNL, 10'd0, 1, die}``. An
erase uses kind ERASE, page 0 and op id ``{JRNL, 10'd0, 0, die}``. Statuses
come back on jst, and ``jst_ready`` is always high. ``jop_urgent`` is low.

After a format the state of every candidate block is unknown and they may hold
roots of an earlier life with high sequence numbers, so the first round erases
every good candidate before it programs root sequence 1.

REPLAY
------

``rpl_req_ready`` is high only while the journal is idle: no record in the
open unit, no write outstanding, an empty ring, no checkpoint in progress and
no config record waiting. REPLAY runs these steps, each a module of its own,
one at a time, so the NAND reads on jop and the DDR reads have one owner at a
time:

#. Root search. Each present candidate block is bisected for its first erased
   page, with single-unit NAND reads of plane 0, unit 0 into the root staging
   unit and a three-beat DDR read of each (an unreadable page counts as
   programmed, a page that reads ERASED or as all ones as erased). A valid root has format version 2
   and a good CRC over bytes 0 to 63. The block is then read down from
   the page below until a valid root turns up. The newest valid root over the
   candidates wins, and the first erased page of every candidate is kept for
   the root logic. With no valid root, REPLAY formats (below).
#. ``fmt_start`` to ``bft_sbt`` and the bitmap clear start, as for a format.
#. Snapshot load: the snapshot units that the root names into pages 64 to
   67 and 72 to 80 (a version 2 root names no bad-map units). The SBT
   entries go into a 1,024-entry shadow table (state, unclean, erase count),
   and SBT unit 2 into a 1,024 x 32-bit summary table, eight addresses a
   beat. The pass over the shadow table writes UNMAPPED into every summary
   entry first, so a root without unit 2 leaves no stale address. The
   namespace entries of the config snapshot and then its extent table are read
   once to find the extents that active namespaces use (entries [base, base +
   count) of each active namespace), one entry a cycle.
#. Checkpoint load: both index units into their live pages, then per covered
   extent the index word, the directory unit into its live page, and the map
   pages that it names straight into the map region. Runs of never
   checkpointed pages are filled with UNMAPPED through the fill engine. An
   extent without a directory unit gets an UNMAPPED directory page, and its
   1,024 map pages only when a namespace uses it. At most 256 map page reads
   are outstanding, and an extent's directory is read only once the reads
   before it are back. Every group with a page read from NAND is marked dirty,
   so the load waits for the bitmap clear before it starts.
#. Config load: the config snapshot goes to ``bft_cfg`` on ``cld``, one entry
   at a time and waiting for each ``cld_done``: namespaces 0 to 31, unmapping
   ends 2,080 to 2,111, the GC tuning 2,112, the retired-die mask 2,113, the
   stream map 2,114 and extents 32 to 2,079. An extent that the load wrote is loaded with a clean
   mark of 1,024, any other with 0, because the map region does not survive
   the cut.
#. Bad maps: every bad-map row of a superblock below ``GEOM_BLOCKS`` that is
   not empty goes to ``bft_sbt`` on ``bld``, one DDR beat each, ORed over the
   factory marks, and ``cld_over`` follows the last row. The rows wait for
   the config load because its GC_TUNE levels are a change that decides
   USER_OVER (:doc:`interface`, Capacity rule). That decision is taken thousands
   of cycles before the first row, against the limit without the grown bad
   blocks, so a drive that was at its limit before the cut keeps its host
   port open and is write-protected instead.
#. INVAL_ALL, then the journal walk (:doc:`formats`, Journal unit). Up to 64
   positions are read ahead into checkpoint pages 0 to 63 and judged in order.
   The read status alone marks a position erased (ERASED), and the walk
   ends after a full stripe of them. A position that reads OK has its header
   beat read from DDR and is judged on magic and sequence only, even when it
   is all ones, because map pages that begin with UNMAPPED entries and summary
   units of pad words look erased by content. An accepted unit's record beats come in bursts of up to eight into a
   16-beat buffer, and one record is applied a cycle: map sets as RAW_WRITE
   and trims as UNMAP on ``jrnl_map_*`` (both mark their group dirty), CONFIG
   records on ``crep``, SB_OPEN, SB_CLOSE and SB_ERASE into the shadow table,
   and BAD_BLOCK as a mark on ``rmark``.
   SB_CLOSE writes the summary address that it carries into the summary
   table, and so does SUMMARY_SET while the shadow entry is CLOSED or VICTIM
   with the record's erase count. SB_OPEN and SB_ERASE write UNMAPPED there.
   After a CONFIG record the walk waits until ``bft_cfg`` raises
   ``crep_ready`` again, so a create's map page fill is done before a later
   record touches the map, and the walk ends only once the last CONFIG record
   is applied, so the closing round snapshots the replayed tables. The walk
   reads ahead only within the current superblock and crosses to the next once
   every position of it was judged.
#. CLEAN_ALL, then INVAL_ALL: the map region holds the whole map and the cache
   is empty, so later fills of the region meet no stale segment.
#. P2L set and area fills (see `P2L rebuild`_): one pass over the shadow and
   summary tables chooses up to 16 superblocks, and the first
   ``reg_geom_pages`` units of the P2L area of each are filled with all ones.
#. Count rebuild, once every mark is in the bitmap: the dirty groups of every
   extent that holds a NAND entry (a directory unit, or a map set of the walk)
   are read in bursts of eight beats, and the entries that point into one
   superblock are added up in runs. Any other group holds only UNMAPPED, so
   its 2,048 beats are skipped. The bitmap row of each extent is read without
   clearing it. A beat whose NAND entries all extend the run takes one cycle.
   The runs are summed per superblock into a 1,024-entry count table, which is
   cleared while the snapshots load. Every beat also goes to the P2L rebuild,
   which writes the GMI of each entry that points into a chosen superblock
   into that superblock's area. The step ends once the last of those writes
   has its response, and the list of rebuilt superblocks is then offered to
   the sequencer on ``rbl``.
#. Sweep: every superblock goes to ``bft_sbt`` on ``sld`` with a zero count,
   followed on ``rcnt`` by its rebuilt count when that is not zero. A CLOSED
   or VICTIM superblock keeps the address of its summary table entry
   (``sld_sum_ok`` high unless the entry is UNMAPPED), so GC reads its
   summary as before the cut. OPEN and ERASING become CLOSED with
   ``sld_sum_ok`` low (GC relocates them by a map scan). A
   FREE superblock that the rebuilt map points into becomes CLOSED as well,
   because its SB_OPEN record was lost to the cut and GC must not find it in
   the pool with data on it. Any other FREE superblock is marked unclean, so
   ``bft_alloc``'s take erases it first. Without an SBT snapshot the table
   keeps its format and only superblocks with a count are loaded (as CLOSED).
   This is why the counts are rebuilt ahead of the sweep, and a superblock's
   ``rcnt`` always follows its ``sld``.
#. Journal restart at sequence 0 and ring slot 0, then the summary pass of
   REPLAY (see `Summary rewrites`_), and a checkpoint round that
   writes every dirty group (every group with a checkpointed page and every
   group the walk changed), both snapshots and a root. The root logic takes
   the newest root and the erased pages from the search, so the round writes
   to a candidate that does not hold the newest root.
#. ``rpl_done_valid`` when that root has its status.

Nothing reaches NAND before the summary pass, and the root of the closing
round is the only write that changes what a later REPLAY finds. The summary
pass and the round write only to the restarted stream, in superblocks that
the old snapshot and journal show as free, so a later REPLAY marks them
unclean, and its walk skips their units as out of sequence. A cut at any
point before the closing root therefore replays again from the same root,
and a cut during the round finds either the old root or the new one. The root of the closing round is
the root that the architecture asks REPLAY to write before it completes and
before GC starts. It names the start of the new journal and is a full
checkpoint of its own: every page of the old checkpoint is written again, so
it needs neither the old journal span nor any older map/journal superblock,
and no chain of spans builds up over repeated cuts. This is what lets
``bft_sbt`` load every map/journal superblock that the sweep sends as an
ordinary closed superblock with no valid count, which GC reclaims once REPLAY
has completed. Writing only the groups that the walk changed would leave the
new root naming pages in superblocks that GC then erases.

A format takes steps 1 and 2, then fills the index and directory pages
(``CKPT_BASE + 126`` on, covered extents + 2 pages) with UNMAPPED, waits for
the fill, ``fmt_done`` and the bitmap clear, sends INVAL_ALL and goes to the
restart. Its round erases every good candidate before it writes root
sequence 1. The format writes nothing to the DDR map region. ``bft_cfg``
keeps a clean mark per extent and has the pages of each new namespace filled
before it commits the namespace (see `Map page fills`_).

``rpl_done_info`` carries the outcome for the config completion: bits 31:28
are 0 formatted, 1 recovered and 2 failed, bits 27:24 the reason of a failure
(2 a DDR read error, 3 an unreadable checkpoint or snapshot unit, 4 no
candidate took the closing root), and bits 23:0 the low bits of the root
sequence that REPLAY started from. A failure completes with status FATAL and
no root written, so the old root still stands. ``bft_cfg`` sets IO_ENABLE only
on status OK.

While REPLAY runs, results pass with ready high and make no records, and the
side sources are held. The closing round runs with the journal open, but
``rpl_req_ready`` and ``ckpt_req_ready`` stay low until REPLAY completes. The
append and durable counts keep counting across a REPLAY.

A CHECKPOINT before the first REPLAY after reset appends its CKPT_START and,
once that is durable, reports ``{BAD_STATE, 28'd0}``, because the bitmap and
the candidate states are unknown.

P2L rebuild
^^^^^^^^^^^

A superblock that was open at the cut has no summary on NAND, so GC could
only relocate it by a scan of the whole map. We rebuild its P2L during the
count rebuild, which reads every map entry anyway, and the sequencer then
writes it on the map/journal stream as the superblock's summary (see
:doc:`formats`, SUMMARY_SET).

The rebuild set is chosen in one pass over the shadow and summary tables,
one superblock a cycle, after the walk. A superblock is taken when the walk
leaves it OPEN, or CLOSED or VICTIM with an UNMAPPED summary entry, unless it
belongs to the map/journal stream. The shadow table keeps a bit for that,
set by an SB_OPEN record with stream 6 and kept through SB_CLOSE. A
map/journal superblock that was opened before the root's journal start has no
such record, so we also leave out the superblock that holds the root's start
unit. One opened earlier still (the successor named before the round) can
take a place in the set, but no map entry points into it, so it is never
listed. The first 16 superblocks in superblock order are taken. Any further
one keeps no summary and GC relocates it by a map scan.

Superblock *i* of the set (0 to 15, in the order taken) uses P2L area *i*,
the 16 MiB from DDR unit ``reg_p2l_base + i * 4096``. ``bft_alloc`` is idle
during REPLAY and opens nothing before it completes, so every area is free.
The area holds the same words as the P2L log of ``bft_alloc`` (see
:doc:`unit_alloc`, P2L log): word ``page * 1024 + die * 16 + plane * 4 +
unit`` holds ``{0, GMI}`` for a unit that the map points to, and every other
word is all ones (the pad marker, which GC skips). Summary unit *k* is unit
*k* of the area, one per page.

Only the first ``reg_geom_pages`` units of each area in use are filled with
all ones, one fill engine request per area, before the count rebuild starts.
The words past them are never read. For example, with three superblocks in
the set on the small geometry of 16 pages, 48 units (6,144 beats) are filled.

During the count rebuild each beat of the map region goes, with the GMI of
its first entry, into a two-beat queue of the P2L rebuild, and the count waits
while that queue is full. A pipeline of four stages then handles it. The
first compares the superblock of each of the eight entries with the 16
members and drops entries that are UNMAPPED or special or lie past
``reg_geom_pages``. The second computes the area beat ({area, page, die,
plane bit 1}) and the word lane ({plane bit 0, unit}) of each entry that hit.
The third takes the lowest remaining entry and every other remaining entry
of the same area beat, one group a cycle, so a beat of sequential data
whose units share one program group leaves in one cycle. The fourth merges
consecutive groups of one area beat, then sends each beat as a single-beat
write with the strobes of its words. A beat with no entry in the set leaves
the pipeline in one cycle, and the queue to DDR holds four beats.

Once the count rebuild is done and every P2L write has its response, the
rebuild offers its list to the sequencer: every member that got at least
one word, lowest area first. This is the same test as a rebuilt count that
is not zero, because both count the map entries that point into the
superblock. A member with no entry needs no summary. The list stays offered
until REPLAY starts again.

.. list-table:: rbl, inside bft_jrnl
   :header-rows: 1

   * - signal
     - width
     - meaning
   * - rbl_valid, rbl_ready
     - 1
     - one entry per handshake, held until taken
   * - rbl_sb
     - 10
     - rebuilt superblock
   * - rbl_ref
     - 32
     - DDR unit address of unit 0 of its area, ``reg_p2l_base + i * 4096``
   * - rbl_ecount
     - 16
     - its erase count from the shadow table (the count of its last
       SB_ERASE)
   * - rbl_last
     - 1
     - the entry is the last of the list
   * - rbl_none
     - 1
     - high when no entry is offered outside the rebuild: the list is
       empty or all taken, or no rebuild ran since reset (a format)

The rebuild writes nothing to NAND, so a cut during it replays again from
the same root.

On the default geometry (2,304 pages, 64 dies of four planes) the fill of
one area takes 294,912 beats, and of 16 areas 4.7 million beats, at about
one beat a cycle. Filling the whole 4,096-unit areas would cost 8.4 million
beats. A full superblock has about 2.36 million data units. Its scatter costs
one write beat per group of sequential units (about 295,000 beats when eight
consecutive GMIs share an area beat, as for sequential host data), and up to
one write beat per unit for random data, 2.36 million. The count rebuild
reads up to 240 million beats on that geometry, so even 16 full superblocks
of random data (38 million writes, at most one a cycle) add about 16% to it,
and a cut with its six or seven open superblocks partly written adds far
less. These figures are computed, not run.

Replay time
^^^^^^^^^^^

On the small geometry the unit testbench measured 3.50 million cycles for a
REPLAY with 34 covered extents (a capacity of two extents), 784 map pages,
43 journal units and two extents with entries (``make unit-jrnl``, test
replay_rebuild_cut_s181, NAND reads of 40 to 440 cycles). The testbench's
config snapshot has random namespaces that use most of the 34 extents, so
most of that time is the UNMAPPED fill of their map pages at about one beat
a cycle (131,072 beats an extent). The count rebuild reads only the dirty
groups of the two extents with entries, 2,048 beats a group. The random
superblock records of the testbench fill the P2L rebuild set, so the fill of
its 16 areas adds 32,768 beats.

On the default geometry with a full capacity (about 1,800 extents in use), we
estimate the load at 240 million cycles if no page was ever checkpointed (fill
at one beat a cycle) or 59 million if every page was (1.9 million page reads,
bounded by tR of 2,000 cycles over 64 dies), the count rebuild at up to 240
million beats (only groups with entries are read), and the walk of a journal
bounded by ``CKPT_LENGTH`` at well under a million, so about 0.3 to 0.5
billion cycles, 0.5 to 0.9 s at 575 MHz, plus the closing round, which
programs again every map page that the load read. This estimate was not run.

Map page fills
--------------

The rule for the DDR map region is that the format fills nothing. ``bft_cfg``
keeps, per extent, a clean mark: the number of 4 KiB map pages of that extent
(1,024 entries each, 0 to 1,024 pages), counted from page 0, known to hold
UNMAPPED since the format, all 0 after a format. NS_CREATE needs, in each
extent it takes, the pages that cover the namespace's LBAs there (1,024 for a
full extent, ceil(remaining units / 1,024) for the last one). Where the mark is
lower, ``bft_cfg`` asks us on ``xfill`` to fill pages [mark, needed) of that
extent with UNMAPPED and raises the mark when we report the fill done, all
before its commit, so the commit keeps its budget. The fill is preparation
time in proportion to the new map space, one DDR beat per eight entries.

Map page *p* of extent *e* covers GMIs ``e * 2^20 + p * 1024`` to ``+ 1023``
and sits at DDR page ``L2P_BASE + e * 1024 + p``. A request is taken when the
fill engine is idle and the format has no request waiting, and
``xfill_done`` pulses once every write response of the fill is back. One fill
runs at a time. The fill runs on to the end of the 16-page group that holds
page end - 1, because a round copies whole groups and the count rebuild reads
them whole, so a page past the namespace's end must never carry what DDR held
at power-up. For example, extent 5, first 3, end 17 writes the 29 pages 3 to
31 from byte address ``(L2P_BASE + 5123) << 12`` on, 3,712 beats.

During REPLAY a fill runs from ``first`` to the end of the extent, whatever
``end`` says. A CONFIG record that the walk replays can take an extent that
the load left alone, and the pages past the namespace's end still hold what
DDR held after the cut, while the count rebuild reads every page of an
extent with NAND entries. The extra pages cost one beat per eight entries,
about 150,000 cycles for a whole extent.

The fill engine writes each page as four 32-beat (1 KiB) bursts of all ones.
It shares the DDR write port with the journal staging writes and the
checkpoint, which go first when they have an address waiting, and it sends
its next address only once the data of its previous burst is out. A journal
burst therefore waits behind at most 32 fill beats, which its eight-beat
staging queue covers at the full record rate. With a record every four
cycles, a whole extent (131,072 beats) takes 148,765 cycles, about 13% above
one beat a cycle, and the journal keeps its rate of 0.25 records a cycle
(xfill_rate test). The map cache sees the journal's ready low for 216 cycles
over that fill, one or two cycles at a time.

The DDR write port has four owners: the journal, the checkpoint, the fill
engine and the P2L rebuild, picked in that order for each address. Each source sends its W beats
only after its address was taken, while ``bft_ddr_arb`` takes an address only
together with its first beat and then runs that burst to its last beat. So we
take addresses into a two-entry queue, which the port drains, and serve W
from the owner of the oldest burst whose beats are not all out. W beats and B
responses follow address order, which two 32-entry owner queues record.

Summary rewrites
----------------

A data superblock's summary normally sits in its own last good positions and
its table entry keeps the PUA of summary unit 0. Four cases need the summary
somewhere else, and in each we write it again on the map/journal stream:

* a summary whose program failed (``bft_alloc`` asks on ``srw`` before the
  close, and the close carries the new address);
* a summary with a unit on a die being drained, before the drain's full
  round;
* a summary held by a map/journal superblock (a summary written again
  earlier) before a reclaim releases that superblock;
* after a cut, every summary held by a map/journal superblock, because
  REPLAY's closing round turns all of them into erasable CLOSED ones, and
  the P2L that REPLAY rebuilt for the superblocks open at the cut.

The writer takes one request at a time: the superblock, its erase count, the
source, an address and the mode. With a DDR source summary unit k is the DDR
unit ``addr + k``. With a NAND source ``addr`` is the PUA of summary unit 0,
and unit k lies k positions after it in the placement order of the
superblock named by the block field, the holder (page by page, every good
die, every good plane, units 0 to 3, as in :doc:`unit_gc`, "Summary walk").
We read the holder's bad map on ``jbad`` and read the N units
(N = ``GEOM_PAGES``) with single-unit reads on jop into a staging area of our
own at DDR unit address ``P2L_BASE + 0x12000``, next to GC's two staging
halves. The reads carry op id ``{JRNL, 0, 1, k[10:0]}`` (bit 11 set, bit 12
clear), at most 32 are in flight, and they share jop with the root
operations of the rounds, which go first when both wait. A summary with an
unreadable unit is left where it is.

The N units then go on jal as one run. The writer takes the port once no
other offer is pending and keeps it until its last unit is taken, and
``mj_pad`` stays low meanwhile, so no pad position falls inside the run. The
units carry jal ids ``0x40 + (k mod 32)``, and the last one ``0x7F``. Once the
run is placed, ``mj_pad`` stays high until ``0x7F`` has its position, and
``mj_urgent`` with it, so the padded group goes ahead of host programs. The run
is accepted only when the announcements on jpos came in order, each id once,
at consecutive positions in one superblock, and ``mj_durable_pos`` has passed
the latest position of ``0x7F``. A recovery round of ``bft_alloc`` announces
every reissued unit again before the durable prefix passes the failed
position, and the last unit with it, so by then nothing of the run is still
to come. Any other outcome places the whole run again, which the
``BFT_JEV_SUMMARY_RETRY`` event counts. Every accepted run pulses
``BFT_JEV_SUMMARY``, which the SUMMARY_WRITES counter counts.

A rewrite for ``bft_alloc`` (mode RETURN) is answered on ``srw_done`` with
the PUA of unit 0. Every other one (mode SET) sends ``sset`` with the
superblock, that PUA and the erase count to ``bft_sbt``, which applies it
only to a CLOSED or VICTIM row with that erase count, so a superblock that
GC collected in the meantime keeps its new life. Only an applied set appends
a SUMMARY_SET record, through the side record path behind ``bft_sbt``'s own
records, and REPLAY applies the record on the same rule.

Passes
^^^^^^

``bft_jrnl_sumw_seq`` feeds the writer. A rewrite of ``bft_alloc`` goes
first, between any two steps of a pass. A pass reads the entry of every
superblock from 1 to ``GEOM_BLOCKS`` - 1 on ``jsnap`` and hands over each
CLOSED or VICTIM one with a summary address that must move:

.. list-table::
   :header-rows: 1

   * - pass
     - when
     - summaries moved
   * - REPLAY
     - after the journal restart, before the closing round
     - every summary whose holder is not the superblock itself, then each
       superblock of the rebuilt P2L list from its DDR area
   * - drain
     - on ``wl_ckpt_req``, before the full round's marking walk
     - every summary with a unit on ``wl_ckpt_die``, which a dry walk of its
       positions decides before any read
   * - reclaim
     - before the marking walk of the superblock X to be reclaimed
     - every summary held by X

The full round starts only once its pass is done (``bft_jrnl_ckpt`` sees
``wl_ckpt_req`` gated by it), and the reclaim asks for its walk only once the
pass for X is done. Both counted rounds after the walk therefore start after
every new address was set and snapshot it, and so does REPLAY's closing
round. REPLAY copies the held summaries before it writes the rebuilt ones,
so the new copies, which lie in the stream's new superblock, are not copied
again. A cut before the closing root replays again from the old root, and
finds the old summaries where they were, because nothing is released before
that root.

Cost at the default geometry
^^^^^^^^^^^^^^^^^^^^^^^^^^^^

With 2,304 pages a summary is N = 2,304 units (9 MiB). Its run takes 2,304
stream positions, 144 map/journal groups of 16 units, handed over at up to
one unit a cycle. Spread over 64 dies those groups program in about three
rounds of tPROG, so a run from DDR is durable about 30,000 cycles after it
starts when the dies are otherwise idle. A NAND source adds 2,304 reads, 32
in flight, about 144,000 cycles at tR = 2,000, as for GC's summary read. A
pass reads 1,023 entries at about ten cycles each (10,000 cycles), and a
drain pass adds a dry walk of one position a cycle, up to 2,304 cycles per
summary or 2.4 million cycles (4 ms) over a full table. On the small
geometry (16 pages) a run is 16 units and a dry walk 16 cycles.

What is not built
-----------------

* The P2L rebuild list of REPLAY is tied empty (``rbl_none`` high), so REPLAY
  writes no summary for a superblock that was open at the cut, and GC
  collects it by a map scan. ``srw_valid`` is tied low at the top, so a
  summary whose program failed is not written again either.

* A reclaim needs its walk and two rounds, and walks run one at a time. A
  stream that fills superblocks faster than that (many FLUSHes during long
  rounds) keeps more than ``MJ_RECLAIM`` of them until it slows down.
* ``cld_epoch`` is 0, because neither the snapshot nor the root holds the
  epoch.
* A superblock of fewer units than the stream can have in flight (128
  journal positions, more during a recovery round) can take the unit of the
  NEXT_MAP_SB record that names it. Each such entry then costs a round before
  FLUSH completes (see `Reach of the replay walk`_).
* While no root candidate can take a root, a lost entry holds FLUSH until the
  next REPLAY.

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
     - map entries covered by the directory and the checkpoint scan
   * - reg_ckpt_base
     - in
     - 28
     - checkpoint area base, byte address bits 39:12
   * - reg_p2l_base
     - in
     - 28
     - P2L region base, byte address bits 39:12, for the P2L rebuild of
       REPLAY
   * - reg_ckpt_length
     - in
     - 24
     - records between length-started rounds, 0 disables them
   * - reg_geom_dies, reg_geom_pages
     - in
     - 7, 12
     - root candidates present, pages per block
   * - reg_geom_planes, reg_geom_blocks
     - in
     - 3, 11
     - planes and superblocks, for the summary walk and passes, and the
       superblocks whose bad-map rows a round writes and REPLAY loads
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
     - records appended, records in durable units that the replay walk
       reaches
   * - jrnl_map_*
     - out
     - 
     - INVAL_ALL during REPLAY, COPY during rounds
   * - jal_*
     - out
     - 
     - unit hand-off to bft_alloc
   * - jpos_*, mj_durable_pos
     - in
     - 
     - positions and durable prefix from bft_alloc
   * - mj_pad
     - out
     - 1
     - pad the partial map/journal group: the urgent unit has no position
       yet, or a round waits for its last units
   * - mj_urgent
     - out
     - 1
     - a forced unit is not yet durable, or ``mj_pad`` is high
   * - jop_*, jst_*
     - 
     - 
     - root programs and erases, REPLAY's single-unit reads (op id bit 12 set,
       bits 5:0 the walk's staging slot), and their status
   * - rpl_req, rpl_done
     - 
     - 
     - REPLAY request and completion
   * - rpl_done_info
     - out
     - 32
     - REPLAY outcome, reason and root sequence (see `REPLAY`_)
   * - cld_*
     - 
     - 
     - config snapshot entries to ``bft_cfg``: valid/ready, then
       ``cld_done``
   * - crep_*
     - 
     - 
     - CONFIG records of the walk to ``bft_cfg``, valid/ready
   * - sld_*, rcnt_*
     - out
     - 
     - superblock loads and rebuilt valid counts to ``bft_sbt``, valid/ready
   * - jrnl_fatal
     - out
     - 1
     - set by an error on a DDR write response or read beat, until reset
   * - ckpt_req, ckpt_start, ckpt_root
     - 
     - 
     - CHECKPOINT request, round start count, root report
   * - wl_ckpt_req, wl_ckpt_die
     - in
     - 1, 6
     - full round request from ``bft_wl``, held until ``wl_ckpt_done``, and
       the die whose root candidate it must avoid
   * - wl_ckpt_done, wl_ckpt_fail
     - out
     - 1
     - pulse once both roots of the full round are written, and its status
       (set when a root failed)
   * - root_retired
     - in
     - 4
     - root candidates on retired dies, never a root target
   * - reg_mj_reclaim
     - in
     - 4
     - closed map/journal superblocks kept before the oldest is reclaimed
   * - mjc_valid, mjc_mj, mjc_dead, mjc_sb
     - in
     - 1, 1, 1, 10
     - the closes of ``bft_alloc`` as ``bft_sbt`` receives them
       (``close_valid``, ``close_mj``, ``close_dead``, ``close_sb``)
   * - mjrel_valid, mjrel_ready, mjrel_sb, mjrel_dead
     - out, in, out, out
     - 1, 1, 10, 1
     - release of a reclaimed map/journal superblock to ``bft_sbt``, with
       ``mjrel_dead`` set when it has no good block left
   * - fmt_start, fmt_done
     - 
     - 1
     - SBT format pulse and its completion pulse
   * - m_ddr_*
     - 
     - 
     - DDR client port: writes (journal ring, index and directory fill, map
       page fills, checkpoint staging, directory and index), REPLAY's reads
       and the directory reads before a full round, whose beats are always
       taken
   * - jrnl_events
     - out
     - 6
     - pulses: 0 unit closed, 1 record appended, 2 root written, 3 REPLAY
       done, 4 summary written, 5 summary run placed again
   * - ssnap_valid, ssnap_sb
     - out
     - 1, 10
     - SBT snapshot request, held until ``ssnap_done``
   * - ssnap_done, ssnap_data, ssnap_sum
     - in
     - 1, 64, 32
     - answer pulse with the entry (layout in :doc:`formats`) and the
       summary address (UNMAPPED without a summary). A round asks every
       superblock twice, for the entry in SBT units 0 and 1 and then for the
       summary address in unit 2
   * - bsnap_valid, bsnap_sb
     - out
     - 1, 10
     - bad-map row request of the round, held until ``bsnap_done``
   * - bsnap_done, bsnap_map
     - in
     - 1, 256
     - answer pulse with the row, for SBT units 3 to 10
   * - bld_valid, bld_sb, bld_map; bld_ready
     - out; in
     - 1, 10, 256; 1
     - REPLAY: a bad-map row of the snapshot, ORed into the row in ``bft_sbt``
   * - rmark_valid, rmark_sb, rmark_index; rmark_ready
     - out; in
     - 1, 10, 8; 1
     - REPLAY walk: the block of a BAD_BLOCK record, marked bad without a
       record
   * - csnap_valid, csnap_addr
     - out
     - 1, 12
     - config snapshot request (0 to 31 namespace entry, 32 + *i* extent
       table entry *i* of the active bank), held until ``csnap_done``
   * - csnap_done, csnap_data
     - in
     - 1, 64
     - answer pulse with the entry (extent index in bits 10:0, clean mark of
       extent *i* in bits 42:32)
   * - xfill_valid, xfill_ready
     - in, out
     - 1
     - map page fill request from ``bft_cfg``, held until ready
   * - xfill_extent, xfill_first, xfill_end
     - in
     - 11
     - extent, and map pages [first, end) of it, first below end, end at most
       1,024
   * - xfill_done
     - out
     - 1
     - pulse once every write response of the fill is back
   * - reg_p2l_base
     - in
     - 28
     - P2L region base, byte address bits 39:12; the summary staging area
       starts 0x12000 units above it
   * - srw_valid, srw_ready, srw_sb, srw_ref
     - in, out, in, in
     - 1, 1, 10, 32
     - summary rewrite of ``bft_alloc``: superblock and DDR unit address of
       P2L unit 0 of its area, valid/ready
   * - srw_done_valid, srw_done_sb, srw_done_ok, srw_done_pua
     - out
     - 1, 10, 1, 32
     - one answer per rewrite, in order, always taken: PUA of the new
       summary unit 0
   * - sset_valid, sset_ready, sset_sb, sset_pua, sset_ecount
     - out, in, out, out, out
     - 1, 1, 10, 32, 16
     - summary address set to ``bft_sbt``, valid/ready
   * - sset_done_valid, sset_done_ok
     - in
     - 1
     - answer of each set, ``ok`` when it was applied
   * - jsnap_valid, jsnap_sb, jsnap_done
     - out, out, in
     - 1, 10, 1
     - entry read of a summary pass, held until done; the answer comes on
       ``ssnap_data`` and ``ssnap_sum``
   * - jbad_valid, jbad_sb, jbad_done, jbad_map
     - out, out, in, in
     - 1, 10, 1, 256
     - bad map of a summary's holder, held until done

A snapshot request holds valid with a stable address until its done pulse,
which may come in any later cycle. Valid drops in the cycle after the done
pulse and stays low for at least one cycle, so each valid period is one
request and must be answered exactly once. An extent table word of the config
snapshot is written as the entry in bits 10:0 and ``mark[10:6]`` in bits
15:11 (:doc:`formats`).

Assertions
----------

``dv/sva/bft_jrnl_check.sv`` is bound to ``bft_jrnl`` and checks:

* valid/ready rules on jal, jrnl_map, the DDR AW and W channels, and on the
  cfgrec, arec, srec, rpl_req and ckpt_req inputs;
* the append count moves by exactly one on each record taken and holds
  otherwise;
* a config record is taken alone and is the next record written;
* the ring's durable count never passes the append count and moves by at most
  one unit's records, and ``jrnl_durable_count`` never passes it and never
  moves back;
* a round is asked for only while the count is held;
* ring ownership: at most 64 units held, no record taken with the ring full,
  the open slot is the one after the held units, no staging write lands in an
  issued unit, the beat and burst queues never refuse a push;
* jpos names only issued, unretired units;
* valid/ready rules on jop, jst always taken, snapshot requests held until
  answered and dropped after;
* a root program only once the durable count has passed the round's capture
  mark (rule 7);
* a root candidate erase only while no root was written since the format or
  another good candidate holds the newest root, and root programs and erases
  only on block 0 of plane 0 on dies 0 to 3;
* REPLAY reads carry op id bit 12 and summary reads bit 11, never both, and
  each reads one unit, and ``jrnl_fatal`` stays set until reset;
* a COPY never writes a staging page whose handed-over unit has not yet
  retired;
* fill requests held until taken, a non-empty range inside one extent, one
  at a time, one ``xfill_done`` per request, ``fill_done`` a single pulse, and
  every fill address 1 KiB-aligned and inside the pages of its request;
* a release held until taken and raised only after two rounds in a row
  ended with a root, and a cover point for a close dropped by a full
  reclaim queue.

``dv/sva/bft_jrnl_rpl_p2l_check.sv`` is bound to ``bft_jrnl_restore`` and
checks the P2L rebuild: valid/ready rules on ``rbl``, ``rbl_valid`` and
``rbl_none`` never together and one of them two cycles after the rebuild
ends, at most 16 members, beats pushed only with room and each with the GMI
of its burst, P2L writes only during the count rebuild and its drain, each a
single beat inside the first ``reg_geom_pages`` units of one of the 16
areas, with whole strobed words that hold a GMI (bit 31 clear), and no
response owed once the list is offered. Cover points: a beat whose entries
go to two area beats, a merge of two groups, a rebuild with members and an
area fill.

``dv/sva/bft_jrnl_sumw_check.sv`` is bound to ``bft_jrnl_sumw`` and checks
one request at a time with one answer each, the ``jbad`` request rules, the
valid/ready rules of its reads, run units, address sets and records, at most
32 reads in flight, run units only while the writer owns jal and with ids
``0x40`` to ``0x7F``, and that every record it appends is a SUMMARY_SET.

Testbench
---------

``dv/unit/jrnl/tb_jrnl.cpp`` drives the unit from C++ models: a result stream
with host, WBUF, GC, TRIM, CSR and JRNL results (valid raised only when the
modeled other consumers are ready), side record sources, a DDR model that
stores every written beat and returns B responses after random delays, a
``bft_sbt`` format model, and an allocator/scheduler model. The checkpoint
models are a map model with write-buffer slots, BUFRES entries and previous
values that produces host updates, flips, trims and GC relocations, a COPY
model that captures segments at acceptance and writes them to DDR with BUFRES
resolved, one in eight up to 2,000 cycles late and so out of order, SBT and
config snapshot ports with changing tables, a fill requester in the role of
``bft_cfg``, and NAND root candidate blocks that start with roots of an
earlier life, enforce in-order programming and inject program and erase
failures. The allocator groups units (with foreign and pad positions mixed
in), issues groups round robin to dies with random program times, so programs
complete out of order, fails programs at random and then reissues the failed
unit and every later issued unit in order, and computes ``mj_durable_pos`` as
the longest prefix of programmed or passed positions. An independent decoder
reads the durable prefix with the rules of :doc:`formats` and checks every
record against the expected stream, the header sequence and first record
number, the forced flag of partial units, that config and round-start records
end their unit, and that ``jrnl_durable_count`` never runs ahead of the
decoded prefix. In the reach test it also walks NAND from the newest root on
the candidates, superblock by superblock as :doc:`formats` describes, each
time the count moves, and checks that the count never passes the last record
of that walk. At each program completion the model also checks that the
unit's ring slot or checkpoint staging page still holds what was read at
issue, and at each root program completion that the root staging is unchanged.

The checkpoint tests end with an independent recovery: the decoder takes the
newest valid root on the candidate blocks, loads the index, directory and map
pages from the durable stream, walks the journal from the root's start as
:doc:`formats` describes, and compares every entry of the covered extents
with the map model, where a live BUFRES(s) counts as slot s's previous value.
It also checks both snapshots against the answers given in that round,
including the clean marks in 64-page steps, and SBT unit 2 against the
summary addresses of the second pass (the SBT model answers every request
with its entry and a summary address that changes now and then, UNMAPPED in
one case of four), and SBT units 3 to 10 against the bad-map rows it gave on
``bsnap``, from a sparse table that gains a bit now and then. After a
REPLAY it compares the rows on ``bld`` with the non-empty rows of the root's
bad-map units, and the marks on ``rmark`` with the BAD_BLOCK records of the
walk, in order.

The DDR model takes writes as ``bft_ddr_arb`` does: an address only while its
first beat is offered and no other burst is open, and beats only for the open
burst.

For REPLAY the stream model places its positions in stripe order over
superblocks 1, 2 and so on, as ``bft_alloc`` does on a geometry without bad
blocks, names the next superblock with a NEXT_MAP_SB record when it places the
position half way through each superblock, as ``bft_alloc`` does, and forces
that record's unit out. A test can leave a superblock's successor unnamed, or
name it only two positions before its end, so that the record's unit lands in
the superblock it names, and it can give the stream superblocks more pages
than the root candidate blocks have (ckpt_single_root takes 64, so that its
three-page root blocks do not make every superblock smaller than the units in
flight). Every
program keeps its units on a NAND model that survives a cut (a failed
program reads UNCORRECTABLE, an unfinished one reads erased), and the next
life's stream starts in a fresh superblock. Single-unit reads on jop return
a root candidate page, a stream unit or an erased unit into DDR, the last
with status ERASED. The map
cache model writes RAW_WRITE and UNMAP through to the map region and answers
CLEAN_ALL, and during REPLAY a COPY takes the map region. Models of
``bft_cfg`` and ``bft_sbt`` take ``cld`` (with ``cld_done`` three cycles
later), ``crep``, ``sld`` and ``rcnt`` with random readies. The expected
rebuild is computed from the NAND model before the cut by the rules of
:doc:`formats`: the newest root, its checkpoint, the walk in stripe order,
the snapshot entries, the summary address of every superblock loaded with
``sld_sum_ok`` (from SBT unit 2, then SB_OPEN, SB_CLOSE, SB_ERASE and
SUMMARY_SET records of the walk, kept for CLOSED and VICTIM) and the counts
of the rebuilt map, where a SUMMARY_SET counts only while the entry is
CLOSED or VICTIM with the record's erase count. The allocator model's side
records mix SB_OPEN, SB_CLOSE and SUMMARY_SET with random arguments.

The summary passes read every entry on ``jsnap``, which the model answers as
FREE with no summary, and fails the test on any ``sset`` or ``jbad``
request, so the unit tests move no summary. The writer itself is tested at
the top level (dr24_retire_summaries, mj_reclaim_rounds and the REPLAY
tests).

The DDR model accepts writes to the map region only while a fill is
outstanding and only inside its pages, and during REPLAY only in the
rebuild tests. At
``xfill_done`` it checks that every beat of the requested pages was written
exactly once with all ones and that no burst of the fill is still waiting
for its response.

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
     - REPLAY writes UNMAPPED over exactly the index and directory pages and
       nothing of the map region, one fmt_start, INVAL_ALL after the fill,
       then journal traffic from sequence 0
   * - format_cut
     - reset in mid-format, then REPLAY again
   * - reset_mid
     - four resets in mid-traffic, with every source presenting in the first
       cycle after reset; readies and valids low during reset
   * - checkpoint_start
     - CHECKPOINT before REPLAY reports BAD_STATE; after REPLAY three
       CHECKPOINTs report OK with root sequences 2 to 4 (a result every 20
       cycles, because random GMIs dirty the 33 covered extents)
   * - ckpt_round_s91, s92
     - three rounds over random hot groups of two extents under traffic with
       BUFRES entries, then recovery
   * - ckpt_stream
     - CHECKPOINT with 51 dirty groups during a record stream of 0.25 a
       cycle (rate measured over the round), then two rounds started by
       ``CKPT_LENGTH``, then recovery
   * - ckpt_alternation
     - nine roots with 3 pages per block: alternation between dies 0 and 1,
       full candidates erased only while the other holds the newest root
   * - ckpt_root_fail
     - a root program failure on die 1 moves roots to die 2, an erase failure
       on die 0 moves them to die 3, then recovery
   * - ckpt_reset
     - two cuts in mid-round, each followed by a REPLAY that rebuilds from the
       newest root (checked as in replay_rebuild), then a round and recovery
   * - ckpt_above_capacity
     - a capacity of 1.25 extents with hot groups in extent 2: two rounds
       checkpoint them, then recovery
   * - ddr_error
     - an error on one DDR write response sets ``jrnl_fatal``, which stays
       until reset and is low after it; the journal drains
   * - replay_roots
     - root search over candidates with an unreadable page above a valid
       root, a failed program, a bad CRC and 40 roots in one block: the
       newest root wins in at most 38 reads; a DDR read error fails REPLAY
       with FATAL; no valid root formats
   * - replay_rebuild_cut_s181, replay_rebuild_fail_s182
     - rounds under traffic with FLUSHes (s182 with 5% program failures and
       reissues), a cut at a random point, REPLAY (s181 cut twice in
       mid-REPLAY first). The map region must equal the map that the
       testbench rebuilds from NAND by the rules of :doc:`formats`; ``sld``,
       ``cld``, ``crep`` and ``rcnt`` must carry the snapshots, the walked
       records and the counts of that map, and ``sld`` the summary address
       of every CLOSED or VICTIM superblock that has one (165 of them in
       s181, 147 in s182). The P2L areas must hold, for the first 16
       superblocks of the rebuild set that the testbench derives from the
       snapshot and the walked records, the GMI of the last map entry that
       points to each position below ``reg_geom_pages`` and all ones
       elsewhere; then traffic, a round and recovery
   * - xfill
     - sixteen fills (one page, a whole extent, extent 2,047, page 1,023 and
       random short runs) under record traffic, with a checkpoint round
       sharing the write port, then recovery
   * - xfill_rate
     - a whole-extent fill beside one map set every 4 cycles: record rate
       0.25 and a result backlog of at most 8 over the fill
   * - mj_reclaim
     - 8 pages a block, ``MJ_RECLAIM`` 1 and length-started rounds under
       traffic. The stream model closes each superblock it leaves and erases
       a released one on NAND at once, so anything still needed in it is
       lost. Releases must name the oldest closed superblock. Two cuts at
       random points after three releases each, each followed by a REPLAY
       checked as in replay_rebuild, then with the length trigger off the
       closed superblocks must fall to at most 1, then recovery
   * - reach_hold
     - 2 dies and 8 pages (256 positions a superblock) under traffic with
       FLUSHes: six times, the superblock after the current one leaves its
       successor unnamed or names it two positions before its end. The
       count must never pass the walk from the newest root. With no other
       trigger a round must start for an unnamed successor; the third time
       a cut lands while the count is held and REPLAY must rebuild what the
       older root reaches (checked as in replay_rebuild); the last three
       times ``CKPT_LENGTH`` rounds run as well. Each time every record
       appended must become durable, then recovery

Round lengths measured (cycles from the CHECKPOINT handshake to the root
report, with the model's partial-group timeout of 6,000 cycles and tPROG of
400 to 4,000 cycles):

.. list-table::
   :header-rows: 1

   * - test
     - dirty groups
     - cycles
   * - ckpt_round_s91, first round
     - up to 20 of 128
     - 38,645
   * - ckpt_stream
     - 51 of 128
     - 107,595
   * - ckpt_alternation, longest round
     - up to 8 of 64
     - 34,706

Most of a round is program time. Each staging group waits for its program
group and its durability before it is reused, and the round ends with three
waits for the stream (pages, index units, then the root). At each wait, and
while staging is nearly full, the round asks ``bft_alloc`` to pad the partial
group (``mj_pad``), but only once no checkpoint unit was handed over for 64
cycles, so the pad request does not cost a group per page. While the durable
count is held (see `Reach of the replay walk`_) it asks after every such quiet
spell, because FLUSH waits for the root and a partial-group timeout would add
to every FLUSH.

Rule 7 also follows from the order of the round: the forced journal unit is
handed over long before the index units, and the root waits for those to be
durable. The durable-count gate and its assertion guard the rule, and a
mutant that removes the gate is not caught by the tests.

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
   * - ``bft_jrnl_ckpt.v``
     - 873
     - 238
   * - ``bft_jrnl.v``
     - 1,292
     - 113
   * - ``bft_jrnl_rpl_snap.v``
     - 781
     - 312
