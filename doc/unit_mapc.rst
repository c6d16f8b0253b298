bft_mapc and bft_ddr_arb
========================

``bft_mapc`` caches the L2P map in 256 KiB of on-chip SRAM and is the only
place where map entries are read or changed. It holds 1,024 segments of 64
entries (8 ways, 128 sets, set = segment[6:0]) and keeps each segment's data as
eight 256-bit rows. Map entry GMI ``g`` lives in DDR at
``(reg_l2p_base << 12) + 4 * g``, so a segment is one 256-byte, 8-beat burst.
``bft_ddr_arb`` merges the DDR client ports of ``bft_mapc``, ``bft_alloc`` and
``bft_jrnl`` onto ``m_axi``.

The RTL is split by function:

.. list-table::
   :header-rows: 1

   * - module
     - content
   * - ``bft_mapc``
     - client arbitration, tag read stage, events, pass entry, the other
       parts
   * - ``bft_mapc_way``
     - way compare, select, actions, pass expansion, write credits
   * - ``bft_mapc_walk``
     - CLEAN_ALL and INVAL_ALL walk
   * - ``bft_mapc_tag``
     - tag RAM and the held tag word, line state, pseudo-LRU, write-back table
   * - ``bft_mapc_mshr``
     - MSHRs, request lists, replay engine, fill and release events
   * - ``bft_mapc_line``
     - line engine: eviction write-backs and fills
   * - ``bft_mapc_data``
     - row read, compute, row buffer, bank arbitration, results
   * - ``bft_mapc_axi``
     - reads into the MSHR buffer, write bursts, copy engine, write responses

Pipeline
--------

Every operation passes seven stages. The select stage turns it into zero or
more row passes, one per 256-bit row the operation touches, and the later
stages handle one pass a cycle. Whole lines (fills and eviction write-backs) do
not pass through these stages. The line engine moves them beside the passes,
so a miss costs the pipeline one slot at the select stage, one replay and two
event slots (the landed fill and the release of its MSHR).

.. list-table::
   :header-rows: 1

   * - stage
     - work
     - deepest logic
   * - arbitration
     - picks one source (internal, or the oldest client request),
       registers the operation
     - 5-way priority mux
   * - tag read
     - reads the set's 8 tags (one 144-bit word)
     - RAM address
   * - way compare
     - 8 tag compares, line state of the set, MSHR and write-back table
       match, registered with the select stage's change of the same cycle
     - 25-bit equality over 32 MSHRs, then the forward mux
   * - select
     - pseudo-LRU victim, action, first pass, tag, line state and MSHR
       changes
     - victim pick, then the action and the credit check
   * - row read
     - row buffer match, bank grant against the line engine, array bank or
       MSHR buffer read
     - 13-bit match over 4 entries, then the grant
   * - compute
     - forwarding, entry compare and replace, unmap mask, write beat
     - 256-bit 4:1 select and one 32-bit compare
   * - row write and result
     - row buffer write, two-entry result register
     - register

A pass that the row read stage cannot take in its cycle waits in a one-pass
entry between select and row read. The select stage moves on while that entry
is empty, so its ready is a register and the row read's stall (the bank grant
against the line engine, the MSHR buffer clash, the row buffer space) never
reaches select and arbitration. A pass that finds the row read stage free goes
straight in, so the entry adds no latency. The row read stage takes the
waiting pass first, and the select stage holds while the entry is full.

Each client port has a one-entry input register, and its ready is asserted
while that register is empty, so every ``*_map_ready`` is a register output.
Held requests enter the pipeline oldest first, and requests accepted in the
same cycle go in client order (host, wbuf, trim, jrnl, gc, csr), so every
ordering rule that is stated from acceptance still holds. A request that
arrives while nothing is held and the pipeline can take it goes straight on to
the tag read, so the registers add no latency.

The arbitration order into the pipeline is: write-response results, walker
result, MSHR events, replays, walker steps, then the oldest client request.
Internal sources are bounded by the misses that clients cause, so no client
waits forever. A client request enters only while at least as many MSHRs
and list entries are free as client requests could still need them ahead of
the select stage (in tag read, compare and select), so the select stage never
finds the MSHRs full, and only while no CLEAN_ALL or INVAL_ALL walk holds the
barrier.

Compare and select
------------------

The compare stage reads the state that decides an operation: the eight tags
of its set, the set's valid, dirty and pending flags and pseudo-LRU bits, the
MSHR that owns its segment and the write-back table entry of its segment. It
registers the compare results, and the select stage acts on them a cycle
later. The select stage is the only place where that state changes, one
operation a cycle, so the only change a registered result can miss is the one
that the operation ahead makes in the cycle this operation moves from compare
to select. That change is forwarded into the registers as the operation moves
on:

.. list-table::
   :header-rows: 1

   * - change in select
     - forwarded when
     - registered result
   * - tag written for a victim
     - same set
     - the whole tag word, and the victim way's compare becomes the
       equality of the two operations' tags
   * - valid, dirty or pending flag or pseudo-LRU bits
     - same set
     - the set's new flags and bits
   * - MSHR allocated
     - same segment
     - match on the new MSHR
   * - MSHR released
     - the matched MSHR
     - no match
   * - write-back table entry allocated
     - the victim is the operation's segment
     - match on the new entry

While an operation waits in compare, the tag RAM output holds, and a tag word
written to its set replaces it in a held register, so the compare reads the
current tags however long it waits. A write-back table entry can be freed by
its write response while an operation waits in select, so the dependency that
an allocated MSHR records is checked against the entry's valid flag in select.

A fill and an MSHR release change the line state and the MSHRs, so they enter
arbitration as events and take effect in select like any operation. When the
line engine has written the last row of a fill, the MSHR is marked landed. The
MSHR block offers one event per MSHR at a time, landed fills before releases,
picked from registered flags. The fill event sets the line valid and clean and
the MSHR filled, and only then does the replay engine stream the list. The
release event frees an MSHR whose list is empty, whose holds are released and
that the replay engine does not serve, and clears the line's pending flag. The
select stage checks these conditions again, because a request may join the
list between the offer and the select, and drops the event if they no longer
hold. Without this, a fill that landed and released MSHR ``m`` in the cycle an
UPDATE that had matched ``m`` moved from compare to select would let the
UPDATE join a free or reused MSHR and lose its write. Internal progress of an
MSHR (read sent, data in, victim read out) does not pass the pipeline, because
no compare result depends on it.

The select stage reads the MSHR of a replay or an event (mode, way, rows,
loaded and landed flags, and whether it may be freed) from a register copy,
not from the 32 MSHRs by index, because that read ahead of the decision
did not fit the cycle. The copy is loaded every cycle with the next state of
the MSHR that select will hold: the one named by the compare stage when the
operation moves on, else the one select keeps. Both candidates are read from
the MSHR flops in parallel with the decision, this cycle's fetch, fill and
hold progress is applied to them, and the select stage's own command is
applied last, as in the MSHR update itself. So the copy always equals the
MSHR, which an assertion checks every cycle. The freeable flag is kept
conservative instead: anything that could end it in the cycle (an append, a
verdict, a release, an allocation or the replay engine taking the MSHR)
clears it, and a release event that finds it clear is dropped and offered
again.

The free MSHR for the next allocation, and the MSHR that the replay engine
takes next, are picked a cycle ahead from registered flags. The free pick
keeps a second choice that skips the current one, for the cycle in which the
current one is taken. A release shows in the free pick one cycle late, which
the admission count covers, since a client request needs three cycles from
arbitration to select. A freed line wakes the MSHRs that wait for a way one
cycle after its release.

A result moves out of the result stage only when every consumer ready is
high. The result stage has a second entry, and a pass leaves the compute stage
while that entry is free, so the consumer readies stop at the result stage and
never reach the select stage or arbitration. A COPY row leaves compute only
when both entries are empty. Passes that produce no result (write-back rows of CLEAN and of the walk,
copy rows) retire from the compute stage and do not wait for the result stage.
The line engine never waits for the result stage, so fills and evictions
progress while consumers stall.

Banking, row buffer and forwarding
----------------------------------

The data array is eight ``bft_ram_1p`` banks of 1,024 x 256 bits, bank = row of
the segment, address = {set, way}. Rows are read and written whole because the
macros have no write mask.

A computed row is never written to the array by its pass. It goes into a
four-entry row buffer, merging into the entry of the same row if there is one.
An entry drains into its bank in any cycle in which the row read stage is not
reading that bank and the line engine has not taken it. The rules that keep
every update are:

* The compute stage takes a row from the row buffer whenever the buffer holds
  it, and from the array otherwise. The buffer always holds the newest copy of
  a row that has not yet drained.
* The row read stage skips the array read when the row is already in the
  buffer. An entry that matches the row of the row read or compute stage is
  never drained, so a skipped read always finds its entry.
* A pass that may write the buffer leaves the row read stage only while two
  entries are free (one for the pass ahead). A waiting pass does not read, so
  some entry can always drain.
* Array data is captured in a hold register in the first compute cycle, so a
  stalled compute stage does not depend on the RAM output.

So three updates to one row in three cycles cost two array reads (the second
pass reads before the first one's row reaches the buffer and is forwarded) and
one drain.

Write-back rows of CLEAN and of the walk, and copy rows, are passes and read
through the buffer.

Line engine
-----------

The line engine has two sides that run at the same time, each on one line at a
time.

* The write-back side takes eviction jobs in the order the select stage queued
  them. It reads the eight rows of the victim into a 16-beat buffer of its own
  and then queues the burst. A job starts only with room for all eight beats,
  so a burst is always complete when it is offered.
* The fill side takes an MSHR whose eight beats are in the MSHR buffer and
  whose victim has been read out. It reads each row from the MSHR buffer,
  writes it into the way, and after the eighth row marks the line valid and
  the MSHR filled. A two-row park buffer holds rows whose bank was busy, so
  the MSHR-buffer reads run at one a cycle.

Each engine access to a data bank follows two rules. The row must be free: no
pass in the pass entry, the row read or the compute stage and no row-buffer
entry holds that array row. This covers passes on a victim that were accepted before its
eviction and are still in flight, and rows of a CLEAN that have not drained.
The bank must be free in that cycle. A bank goes, in order, to an engine access
that has waited three cycles, the row read of a pass, a row-buffer drain, the
write-back side and the fill side. The three-cycle rule keeps a run of passes
to one bank from holding back a fill, and then the pass waits one cycle. A
pass never waits for the engine otherwise. The MSHR buffer gives its banks to
arriving read beats first, then the row read of a non-allocating pass, then
the fill side.

So a miss to a dirty line costs about 18 bank cycles (eight reads, eight
writes, the allocation and the replay), but only two of them are pipeline
slots, and the others overlap with hits on the other seven banks.

Misses and MSHRs
----------------

The select stage sees the tags, the line state (valid, dirty, pending per line,
in flops) and the 32 MSHRs, as the compare stage registered them. A request to a segment that has an MSHR joins that
MSHR's list, even if the line is already filled, so per-segment order is
acceptance order. Otherwise it hits, or it allocates an MSHR:

.. list-table::
   :header-rows: 1

   * - request
     - on a miss
   * - LOOKUP, UPDATE, CAS, RAW_WRITE
     - picks a victim among ways with no MSHR (an invalid way first, then
       pseudo-LRU), writes the new tag, and fetches the segment as one 8-beat
       read. A dirty victim is queued for the line engine, which reads it out
       and sends it as one burst. The fill waits until the engine has read
       the victim. With all eight ways pending the MSHR waits without a way
       and retries when any line frees
   * - GC_LOOKUP, GC_CAS
     - non-allocating: reads the one beat that holds the entry. A successful
       GC_CAS writes that beat back with a 4-byte strobe
   * - UNMAP
     - non-allocating: reads the rows it touches, produces the row results and
       writes those rows back in one burst with strobes on the changed entries
   * - COPY
     - non-allocating: reads the 8 rows
   * - CLEAN
     - nothing to write; the result follows any write-back of the segment
       still in flight

MSHR rules:

* At most one MSHR per segment. Only the select stage allocates, one request
  a cycle, and the allocation is forwarded to the request behind it.
* A list is replayed in append order. A filled MSHR streams its list; any other
  MSHR replays one request at a time, because the select stage may send that
  request back: a non-allocating request whose rows are not in the MSHR buffer
  starts a new read, and an allocating request behind a non-allocating one
  turns the MSHR into a fill (it takes a way and fetches the whole segment).
* An MSHR frees only when its list is empty, no replay of it is in flight and
  its hold count is zero, and only through its release event. The hold count
  covers passes still reading its buffer and its own strobed writes until
  their write response.
* A read for a segment waits until every write of that segment has its write
  response. An evicted segment is kept in a 16-entry write-back table until its
  response, and an MSHR allocated for it records the dependency. A
  non-allocating MSHR's own writes are covered by its hold count.
* A non-allocating request that changed the segment drops the MSHR buffer, so
  the next request reads DDR again.
* A fill starts only once the line engine has read out the victim of its
  MSHR, and the line is valid and the MSHR filled only when the fill event
  passes the select stage, after the fill's last row is in the array.

The MSHR buffer is four ``bft_ram_1p`` banks of 64 x 256 bits (two rows per
MSHR per bank). Read beats are written the cycle after they arrive and have
priority; a pass that reads the same bank waits a cycle.

When requests meet
------------------

.. list-table::
   :header-rows: 1

   * - case
     - outcome
   * - operations on one row in consecutive cycles
     - each sees the previous one's result, through the row buffer
   * - a request to a segment with a fill outstanding
     - joins the list and replays after the fill in acceptance order
   * - a fill lands, or its MSHR is released, while a request to the segment
       is in arbitration, tag read, compare or select
     - the request either joins the list before the release, which the
       select stage then drops, or sees the released MSHR and hits the line
   * - a host UPDATE behind a GC_CAS that missed on the same segment
     - the GC_CAS completes first (one-beat read, strobed write), then the
       MSHR becomes a fill after the write response and the UPDATE replays on
       the filled line
   * - two GC accesses to one cold segment
     - the second replays from the MSHR buffer if its row is loaded and the
       first did not change the segment, else it reads again
   * - a request to a segment being evicted
     - misses, and its read waits for the write-back response
   * - passes on a line when a miss takes its way
     - the write-back reads each row only after the passes on it have left
       the row read and compute stages and their row-buffer entry has
       drained, so it carries every update accepted before the eviction; the
       fill writes each row under the same rule
   * - a CAS that loses a race
     - ``ok`` = 0, ``new`` is the value offered, the entry is unchanged
   * - CLEAN or COPY of a line with updates in flight
     - covers every update accepted before it and none after
   * - misses to different segments
     - complete in any order

Operations and results
----------------------

Every operation gives exactly one result with ``mres_last`` = 1, except UNMAP,
which gives one result per row touched (``mres_gmi`` = first entry of the row,
``mres_row`` = the eight old entries, ``mres_row_mask`` = entries in range that
were not UNMAPPED, ``mres_last`` on the final row). UNMAP covers entries
gmi[5:0] to value[5:0] of the segment, and a last entry below the first is
taken as the first.

.. list-table::
   :header-rows: 1

   * - op
     - result
   * - LOOKUP, GC_LOOKUP
     - ``old`` = ``new`` = entry
   * - UPDATE, RAW_WRITE
     - ``old`` = entry before, ``new`` = value
   * - CAS, GC_CAS
     - ``old`` = entry before, ``new`` = value, ``ok`` = (entry = expect)
   * - CLEAN
     - after the segment's write-back response (at once if clean or absent)
   * - COPY
     - after the staging write response. The 64 entries go to
       ``(value[27:0] << 12) + segment[3:0] * 256``, the segment's place in
       its 4 KiB map page, with every BUFRES(s) replaced by ``pv_rd_value``
       of slot s
   * - CLEAN_ALL
     - after every dirty line was written back and every write of the cache
       has its response
   * - INVAL_ALL
     - after every MSHR drained and every line was dropped without
       write-back
   * - codes 11 to 15
     - ``ok`` = 0, no effect

``old`` and ``new`` are zero for CLEAN, COPY, CLEAN_ALL and INVAL_ALL. CLEAN_ALL
and INVAL_ALL stop new client requests until their result; the walk waits for
all MSHRs to drain, then visits each set once.

AXI SLVERR or DECERR on a read beat or a write response sets ``mapc_fatal``,
which holds until reset, and pulses ``mapc_events[BFT_MEV_AXI_ERROR]``. The
data is used as returned. ``mapc_events`` also pulses HIT and MISS for every
client request at the select stage and WRITEBACK for every dirty-line burst.

DDR traffic
-----------

Reads are accepted only against an open request, so ``m_ddr_r_ready`` stays
high while reads are outstanding and never waits on the result stream. Write
bursts are offered on ``m_ddr_aw`` and ``m_ddr_w`` only once all their beats
are buffered, so the W beats of an accepted address never wait either. The
pipeline's beats (16, reserved at the select stage) and the line engine's
beats (16, two bursts) sit in separate buffers, but their bursts share one
queue of 16, reserved at the select stage. That queue keeps a CLEAN and a later
eviction of the same segment in the order they read the array, so DDR ends
with the newer data. The copy engine has its own 8-row buffer and looks up
one BUFRES slot a cycle on ``pv_rd``. ``pv_rd_valid`` and ``pv_rd_slot`` are
registers, and the ``pv_rd_value`` that ``bft_wbuf`` returns a cycle later is
registered before it replaces the entry, so the slot lookups of a row follow
one a cycle and the row leaves three cycles after its last lookup. A COPY row
leaves the compute stage only once both entries of the result stage are
empty, so every UPDATE result ahead of it has reached ``bft_wbuf`` before the
first ``pv_rd`` of the row.

``bft_ddr_arb`` gives client i AXI ID i (``awsize`` = ``arsize`` = 5, INCR).
Reads are granted round robin with several outstanding per client, and read
beats and write responses are routed by ID, so each client sees its own
responses in order. A write is granted round robin to a client that offers both
``aw_valid`` and ``w_valid``, and the burst's beats pass through before the next
grant, so W order follows AW order. Clients must therefore present a write
address only with its whole burst ready, and must accept their own read beats
and write responses without waiting on another DDR transfer, because a held
beat holds the shared channel. ``bft_mapc`` does both.

Reset
-----

Every control register resets. The client readies are low while ``rst_n`` is
low and for the first cycle after, and the cache is empty after reset. RAM
contents are never relied on: a line is valid only through its flop.

Verification
------------

``make unit-mapc`` builds two Verilator testbenches with ``--assert`` and
random initial state into ``unit/mapc`` of the build folder. It fails when a
test fails or when the read-mix or all-write throughput figure is missing
from the log. The map model applies each
request in acceptance order (requests of one cycle in client order) and
predicts every result, and a DDR model returns
reads after 220 cycles and applies writes when it sends the response, so a read
issued before a write response returns stale data and fails. A watchdog fails a
test when requests or results wait and nothing is accepted or answered for
50,000 cycles, so a hang ends its test quickly.

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - basic
     - directed hits, CAS outcomes, same-row runs, UNMAP, GC_CAS, COPY, CLEAN,
       an illegal code
   * - random_mix
     - all clients over 3,000 segments, backpressure on every channel, CLEAN_ALL
       and DDR compare
   * - same_row
     - three clients on two segments at up to one request a cycle
   * - gc_race
     - GC_LOOKUP and GC_CAS racing host and wbuf requests on cold segments
   * - unmap_copy
     - UNMAP, COPY with a changing ``pv_rd`` model, CLEAN, cached and cold
   * - consumer_stall
     - each consumer ready low in 3% of cycles, plus stalls of 300 to 1,000
       cycles that never overlap, so some ready is low in 35% to 50% of
       cycles; fails unless its 10,000 requests are taken within 400,000
       cycles
   * - reset_mid
     - four resets in mid-traffic with a request in the first cycle after
   * - inval_all
     - dirty lines dropped, later reads against DDR
   * - axi_error
     - 5% SLVERR, fatal status set and cleared only by reset
   * - gc_hot
     - GC_LOOKUP and GC_CAS racing host UPDATEs and wbuf CAS on 12 segments a
       set, so segments are cached, filling, evicted and cold in turn
   * - clean_evict_order
     - CLEAN of a dirty line, a new update, then its eviction, with a slow
       write channel: the line reads back the newer value
   * - client_order
     - five clients on one entry, one or two arriving a cycle in a random
       order while the results are stalled, so they wait at their ports and
       each result shows the order they entered in
   * - cex_wb_read_order, cex_row_forward, cex_bank_write_read,
       cex_fill_join, cex_replay_tail, cex_evict_inflight
     - the Murphi counterexamples, as listed in the model-checking document
   * - dr26_fill_stage
     - a miss, then an UPDATE and a LOOKUP to its segment, swept over 90
       arrival times with a 24-cycle DDR read. It fails unless the sweep
       reaches every pairing of a fill step (the line engine's last row, the
       fill event in select, the release in select) with the UPDATE in
       arbitration, tag read, compare and select
   * - throughput
     - host LOOKUP 55%, UPDATE 40%, CAS 5%
   * - throughput_read
     - host LOOKUP only; fails below 0.25 operations a cycle
   * - throughput_write
     - host UPDATE and wbuf CAS, one each a cycle offered; fails below 0.5
       operations a cycle
   * - ddr_arb
     - four clients, random bursts and backpressure, every beat and response
       to its client once, written data checked

Bound checkers (``bft_mapc_check``, ``bft_mapc_mshr_check``,
``bft_mapc_line_check``, ``bft_mapc_pass_check``, ``bft_ddr_arb_check``) cover the client, result and
DDR handshakes, no ready on a port whose register is full, one oldest
held request, no ready in reset, the sticky fatal status,
one MSHR per segment, list replay order, MSHR free only when drained, the pool
and MSHR counts, one access per bank a cycle with the line engine only on
rows that no pass or buffer entry holds, the pass entry held until the row
read takes it, and W beats against the burst
length.

The throughput tests first warm 512 segments, then offer one request a cycle
from each client of the mix, with 90% of them to the warm segments and 10% to
cold ones, with no backpressure and the 220-cycle DRAM. Every test fails if
the hit rate leaves 0.85 to 0.95. Measured by ``make unit-mapc``:

.. list-table::
   :header-rows: 1

   * - mix
     - operations a cycle
     - hit rate
     - MSHRs in use, average
     - AXI beats a cycle (read and write)
   * - host LOOKUP, UPDATE, CAS
     - 0.73
     - 0.88
     - 23.1
     - 0.97
   * - reads only
     - 0.72
     - 0.88
     - 23.0
     - 0.71
   * - all writes (UPDATE and CAS)
     - 0.69
     - 0.88
     - 22.2
     - 1.19

A one-unit read command needs one request and a one-unit write two (the
UPDATE and the flip CAS), so one command every 4 cycles needs 0.25 to 0.5
requests a cycle. With fills and write-backs as passes, a miss would cost
about 18 pass slots. With the line engine it costs four (the select, the
replay, the fill event and the release), and the all-write mix is held by the
write side: nearly every victim is dirty, so a miss also costs an eight-beat
burst, and the 16 write bursts that may wait for their response (100 cycles in
the testbench's DDR model) run out first. In the read mix every miss holds an
MSHR for about 270 cycles around its 220-cycle read, and the events of a miss
take slots that hits would otherwise use.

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
   * - ``bft_mapc_data.v``
     - 633
     - 247
   * - ``bft_mapc_mshr.v``
     - 660
     - 284
   * - ``bft_mapc_way.v``
     - 751
     - 351
   * - ``bft_mapc.v``
     - 1,053
     - 149
