Model checking
==============

The map protocol and the bft_mapc pipeline were model-checked in Murphi before
their RTL was written. There are two models in ``dv/model``, both run by the
rumur checker. ``map_protocol.m`` follows the messages between the units that
own a map entry (bft_cmd_in, bft_mapc, bft_wbuf, bft_alloc, bft_sbt, bft_gc and
bft_jrnl) with every pipeline taken as one atomic step. ``mapc_pipeline.m``
follows bft_mapc cycle by cycle with its tag table, data array, row buffer,
MSHRs and a DDR that returns out of order. Both are sized at the smallest point
where requests collide. The rules in `Rules from the models`_ bind the
specification, and every counterexample has a directed test in
`Directed tests`_.

Running the models
------------------

``make model`` builds and runs both models. It is not part of CI. rumur
(Debian package ``rumur``) writes a C verifier to ``model`` in the build
folder (``build/model`` unless ``BUILD`` is set), which is
compiled with ``cc -std=c11 -O2 -mcx16`` and run with two threads and
deadlock detection in ``stuck`` mode. The LBAs of the protocol model are a
scalarset, so the checker folds states that differ only by LBA names. A run fails on any
error, on a deadlock and after 300 seconds. The log of each model is kept
beside its verifier as ``<model>.log``.

.. table:: Measured runs (two threads)

   ================= ========== ============ ==========
   model             states     rules fired  wall time
   ================= ========== ============ ==========
   map_protocol      887,790    4,023,316    181 s
   mapc_pipeline     555,774    1,445,091    320 s
   ================= ========== ============ ==========

Both finish with no error, no deadlock and every liveness property proved.
The times are from runs on a machine shared with other builds. The pipeline
model's 320 s was measured with a load average of about 30, over the five
minutes that ``make model`` allows, and an earlier version with 1% fewer states
took 141 s on a quieter machine. That model grew with the select stage, the
MSHR events and the pass entry between select and row read. Its result stream stalls
only in a cycle in which it offers a result, as the RTL's does, which keeps it
inside the limit.

Map protocol model
------------------

The model holds two LBAs, two host slots and one GC slot, three superblocks of
two units, a journal of four positions holding units of up to two records, and
an SBT count queue of two entries. Values in the map are UNMAPPED, a PUA or
BUFRES(slot). Every host command gets the next token of its LBA, and a NAND unit
keeps the LBA and token it was programmed with, so the checker knows which
command a read or a replayed entry returns.

A host WRITE takes a slot and sends an UPDATE, which bft_mapc turns into
BUFRES(slot), giving the old value back. The slot records a NAND previous value,
or inherits the previous value of the slot it replaces. bft_alloc places the
slot in the open superblock and the program completes on s_nstat. The flip CAS
expects BUFRES(slot) for a host slot and the copied PUA for the GC slot. A
successful flip appends a record and queues a count entry (+1 for the new
superblock, -1 for the previous value). A TRIM unmaps the entry, appends a
record and takes the count from the previous value of a BUFRES entry, which it
drops. GC picks a closed victim, looks up each unit through its P2L and copies
those the map still holds. A FLUSH opens a generation and completes when every
older host slot and trim has resolved and the journal is durable past the tail
taken at that point. Journal units are issued in sequence, the durable prefix
is the run of resolved positions (programmed, failed or skipped), and a
failure issues the failed unit and every later issued unit again. The
checkpoint is one atomic step that writes the map with BUFRES(s) replaced by
the previous value of s. A power cut drops programs in flight (as erased or as
unreadable pages), the DDR map, the slots and every queue, and REPLAY walks the
journal from the checkpoint image.

The run starts with one LBA durable in superblock 0 next to a dead unit, and
is bounded by a budget:

.. table:: Run budget of map_protocol

   ================================ =======================================
   item                             budget
   ================================ =======================================
   host WRITE or TRIM, GC copy      2 in total (a victim costs its count)
   READ                             1
   FLUSH                            1
   fault                            1 (power cut, journal program failure or
                                    skipped journal position)
   ================================ =======================================

The model checks these properties:

- A message that its receiver does not expect (an UPDATE for a freed slot, a
  program status for a slot that is not programming, a result naming a slot of
  another entry) is an error.
- No unit is referenced twice, counting the previous value of every BUFRES
  entry.
- A superblock's valid count plus its queued count entries equals its
  references, and at quiescence the count equals the references and no live
  destination is left.
- Every entry holds the latest acknowledged token of its LBA, a READ returns
  it, and its NAND read still finds it.
- An erase finds no reference in the map, in a previous value or in the map a
  cut would replay, and no live slot programming into the superblock.
- A cut at any point replays a map in which every entry holds a programmed
  unit of its LBA no older than the last completed FLUSH, and the hardware's
  durable count never runs ahead of what the walk applies.
- Quiescence is reachable from every state (liveness), and a state with no
  enabled step is a deadlock. A run that has spent its budget ends on a
  self-loop rule that needs quiescence.

Pipeline model
--------------

The cache has one set of two ways over three DDR segments. A segment is two
rows of two entries, and row ``r`` of either way sits in bank ``r``, a one-port
bank without write mask. There are two MSHRs and up to four DDR transactions.
Each clock cycle the checker chooses a new request (LOOKUP, UPDATE or a
non-allocating GC CAS on one of five entries, or none), which DDR transaction
completes (or none) and whether the result stream stalls. The run accepts
three requests. Segment A starts clean in way 0 and segment B dirty in way 1.

The stages are arbitration, tag read, way compare with MSHR match, select,
row read, compute and row write with the result. The way compare registers
the MSHR that owns the request's segment and the way that holds it, and the
select stage acts on what was registered: it joins the list, hits, or
allocates an MSHR and takes a victim way. Only the select stage changes tags
and MSHRs, and its change of a cycle is merged into the result that the way
compare registers in that cycle (the model's ``BYPASS`` constant turns this
forward off). Arbitration serves a GC beat, then MSHR events, then MSHR
replays, then a new request. A request answers with the old value of its
entry. The select stage marks a line dirty when a write hits it, as the RTL
does.

Three MSHR events pass the pipeline like requests and act in the select
stage: the choice of a way for an MSHR that found none free, a landed fill
(the line becomes valid and the MSHR starts replaying), and a release. An MSHR
has at most one event in flight, and the select stage checks the event's
condition again, so a release whose list gained a request meanwhile is
dropped, and a GC fence that gained one becomes a normal miss.

Fills and eviction write-backs do not pass the stages. A line engine beside
them reads one victim row and writes one fill row a cycle, each side serving
one MSHR at a time. An engine access takes a bank only in a cycle when no pass
reads or writes that bank, and a row only when no pass in the row read,
compute or row write stage holds it. A fill starts once its segment is back
and the victim has been read out, and after its last row it marks the MSHR
landed, for the fill event. A victim way is chosen among the ways that no
MSHR holds, so passes accepted before the eviction can still be on it. Each result is checked
against a reference map that is applied in acceptance order, so the model finds
stale reads, lost updates and results out of segment order. Every request must
be answered exactly once, the array and DDR must equal the reference map
whenever the cache is quiet, and every request must eventually be answered
(liveness).

What the models leave out
-------------------------

Both models are cut to finish well inside five minutes. A budget of three
commands in the protocol model takes more than ten million states, which is
why the budget is two.

- The protocol model has one open superblock for every stream, no program
  groups or padding, no PROGRAM_FAIL, no LOST entries, no config records or
  epochs, no namespace translation and no pacing credits (a host WRITE is
  admitted only while the free units exceed the unplaced slots by a
  superblock, which stands in for the GC reserve). Trackers are exact, so hash
  collisions are not modelled.
- The checkpoint is atomic, so the capture timing of ordering rules 7 and 8
  is not checked, only the BUFRES replacement. A cut during REPLAY and a second
  cut are not modelled.
- The stale relocation CAS of the design review (a victim erased and reused
  while a GC slot still expects one of its PUAs) needs a third command and is
  not reached. The erase rule keeps that condition, and the formal proof of the
  relocation CAS covers it.
- The pipeline model has one set, no CLEAN, segment UNMAP or RAW WRITE, no GC
  LOOKUP (it is the GC CAS without a write) and a fixed victim choice (the
  lowest idle way) in place of pseudo-LRU. The RTL's select stage also waits
  for write credits, which the model leaves out, and the RTL's one-cycle lag
  of the free MSHR pick after a release is not modelled. An MSHR that found
  no free way takes one through an event in the model, where the RTL replays
  the request that waits on it. The line engine moves rows, not
  DDR beats, so the MSHR buffer and its bank conflicts are not modelled, and
  its sides serve MSHRs in index order rather than in eviction order. The
  rule that gives a bank to an engine access after three cycles of waiting is
  left out, because it only delays passes. At three requests the model cannot
  make a fill overtake the write-back of its own victim (rule 22): the second
  dirty eviction needs a segment whose read waits for the first write-back.

Rules from the models
---------------------

Rules 9, 17 and 18 are choices that the models needed before they could be
written. Every other rule was weakened in a copy of its model, and the copy
failed, unless the rule says otherwise.

Map protocol:

1. A superblock counts a live destination from the placement of the slot until
   the SBT applies the count entry of its successful flip. The release travels
   in that count entry. A failed flip releases its destination at once.
2. A superblock is not erased while a live slot has its destination in it,
   even at a valid count of zero (GC skips the BUFRES entry of that slot).
3. The replay walk ends only after a full stripe of consecutive erased
   positions. A position that the allocator skipped counts as resolved in the
   durable prefix.
4. The flip CAS of a slot is sent only after the slot's UPDATE result has
   returned, and an UPDATE that reaches a slot which is not waiting for it is
   an error.
5. A slot that replaces BUFRES(s) inherits the previous value of s, and the
   count of a previous value drops only when a flip or a trim produces its
   record.
6. FLUSH takes its journal tail when the last older slot and trim has
   resolved, not at acceptance.
7. A WRITE that overlaps a write of the generation being flushed waits for
   that FLUSH. The same wait for a TRIM is not needed by the model: the trim's
   record always precedes the failed flip of the older slot, so the FLUSH tail
   covers it. The wait is kept, because it only delays.
8. The erase waits for the journal to be durable past the tail taken when the
   count reached zero, and for every read translated to the superblock.
9. A tail that falls past the last journal position, because the journal is
   full, holds FLUSH and erase until the next checkpoint. The model's range
   check found this case.
10. The checkpoint writes the previous value of s for BUFRES(s). Writing
    UNMAPPED instead loses a flushed write.
11. A trim that drops the previous value of BUFRES(s) is bookkeeping only,
    because nothing reads the previous value of a slot that the map no longer
    names.

Map cache pipeline:

12. No read of a segment (a fill or a one-beat GC read) is issued while a
    write-back of that segment is outstanding, from the victim choice until its
    write response.
13. The compute stage takes its row from the row-write stage when both hold the
    same row, and the row-write stage then skips its array write, so a run of
    operations on one row costs one read and one write.
14. A row read in the cycle of an array write to the same bank takes the
    written row when it is the same row, and stalls the front of the pipeline
    for one cycle otherwise.
15. A request that reaches way compare while an MSHR exists for its segment
    joins the MSHR's list, even if the tag already hits.
16. An MSHR is freed only when its list is empty and its last replay has
    passed the select stage.
17. A new request is admitted only while free MSHRs outnumber the new requests
    in tag read, way compare and select, so the select stage never waits for
    an MSHR and replays are never blocked behind a miss.
18. A GC access that misses takes an MSHR as a fence without a way. It reads
    one beat, passes the pipeline with that beat and writes one strobed beat.
    After the write response the MSHR becomes a normal miss if requests joined
    it, and is freed otherwise.
19. The victim's tag is invalidated when the way is chosen, so no pass
    accepted later hits it. This rule was not weakened.
20. The line engine reads a victim row only when no pass in the row read,
    compute or row write stage holds that row, so the write-back carries every
    update accepted before the eviction.
21. The line engine writes a fill row only when no pass in those stages holds
    the row, so a pass on the line that was there before cannot write its old
    row over the fill.
22. A fill starts only after the line engine has read out its victim. The unit
    testbench found this case (a write-back queued behind others while the
    fill's segment came back), not the model.
23. Every change of a tag or an MSHR, a fill's valid line and an MSHR release
    included, is made by the select stage, and the change it makes in a cycle
    is forwarded into what the way compare registers in that cycle. With the
    forward off, the checker finds a request that hits a way whose tag the
    select stage dropped for a victim in the cycle the request left the way
    compare. The unit testbench shows the release case of the same rule: a
    copy of the RTL without the forward of a release makes an UPDATE join a
    free MSHR (``dr26_fill_stage``).

Directed tests
--------------

Each counterexample below was found by the checker, either while the model was
being written (rules 1, 3 and 12) or on a copy with one rule weakened. With rule
16 weakened, a replay misses and finds no free MSHR. The map-cache rows name
their test in ``make unit-mapc`` (``tb_mapc``).

.. table:: Counterexamples as directed tests

   ==== ============================================== ==============================================
   rule stimulus                                       expected outcome
   ==== ============================================== ==============================================
   1    Two WRITEs to different LBAs land in one new   The superblock is not erased until both count
        superblock and both flip while the SBT count   entries are applied, and it then holds two
        queue is held full                              valid units (top-level, queue backpressure).
   2    WRITEs overwrite both units of a closed        No erase of the destination superblock before
        superblock and are placed in another one that  the flips, audit passes (top-level).
        fills; hold the programs before the flip
   3    TRIM, then skip the next journal position      REPLAY applies the unit after the skipped
        (bad plane), FLUSH, power cut                  position, the LBA reads ZERO (top-level).
   4    WRITE whose program status arrives before its  The flip CAS waits for the UPDATE result, the
        UPDATE is accepted by bft_mapc                  entry ends at the new PUA (wbuf unit test).
   5    Two WRITEs to one LBA, the second UPDATE       The SBT count of the old unit drops once, at
        before the first flip, then both flips         the second slot's flip (top-level audit).
   6    WRITE, FLUSH while the flip is pending, then   FLUSH completes only after the flip's journal
        the flip                                       unit is durable; a cut after it reads the
                                                       WRITE's token (top-level).
   7    WRITE, FLUSH, WRITE to the same LBA before the The second WRITE waits for the FLUSH; a cut
        first flips                                    after the FLUSH returns the first token.
   8    READ translated to a unit, then overwrite and  The erase waits for the read; the read returns
        let GC empty the superblock                    the old token (top-level).
   8    TRIM empties a superblock, journal unit not    No erase before that unit is durable; a cut
        yet programmed                                 replays the old entry intact (top-level).
   10   WRITE after FLUSH, checkpoint before the       REPLAY returns the flushed token (top-level).
        flip, power cut
   12   A dirty B evicted by misses to its set, then   The GC read waits for the write response and
        a GC LOOKUP or GC CAS to B, with DDR reads      sees B's written-back value
        returning long before writes                   (``cex_wb_read_order``).
   13   UPDATE, UPDATE, LOOKUP on one row in           The LOOKUP returns the second UPDATE's value;
        consecutive cycles                             one array write (``cex_row_forward``).
   14   UPDATE row r, access to another row, LOOKUP    The LOOKUP returns the UPDATE's value, on one
        row r, back to back                            way and across two ways of one bank
                                                       (``cex_bank_write_read``).
   15   Miss to C, then an UPDATE to C swept over the  Results of C leave in acceptance order
        cycles around the fill                         (``cex_fill_join``).
   16   Miss with two listed requests and a later      The later request replays after the other two
        request swept over the cycles around the last  (``cex_replay_tail``).
        replay
   20   A write on line A, then a miss that takes A's  The write-back carries the write; a later
        way while the write is in the array stages     access to A reads it (``cex_evict_inflight``).
   21   A pass on line C still in the array stages     The fill waits for the pass; C's and the new
        when a miss takes C's way and its segment      segment's results are right
        comes back at once                             (``cex_evict_inflight``, see below).
   22   Dirty evictions queued behind a slow write     The fill waits for its victim's write-back;
        channel while the fill's segment comes back    DDR holds every written-back value
                                                       (``cex_evict_inflight``).
   23   Miss to C, then an UPDATE to C swept so that   Every result of C matches the map model, and
        the fill's landing, the fill event and the     the sweep reaches each pairing of fill step
        release meet it in arbitration, tag read,      and UPDATE stage (``dr26_fill_stage``).
        compare and select
   ==== ============================================== ==============================================

``cex_evict_inflight`` fills a set, leaves one way cached behind seven pending
misses, holds three accesses to that way in the array stages with a result
stall, and evicts it with a miss whose DDR read returns after two cycles. A
copy of the RTL without the row check of the write-back side, or without the
fill's wait for its victim, fails this test. A copy without the row check of
the fill side passes it: the unit testbench's DDR model returns one ID's reads
in order, so the fill's segment always comes back after those of the seven
pending lines, when the stalled passes have long left. The check is kept, and
rule 21 rests on the model.
