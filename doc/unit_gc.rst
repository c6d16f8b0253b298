Garbage collector (bft_gc)
==========================

``bft_gc`` keeps the free pool of ``bft_sbt`` above the GC_TUNE low watermark.
It takes victims from the victim index, finds the units of each victim that
the map still holds, has each one read into a GC buffer and placed on a GC
stream through a write-buffer slot, and asks for the erase once the victim is
empty and ordering rule 6 holds. It also paces host writes and sets the pool
floors that keep GC and the map/journal stream moving when the pool runs dry.

The unit is split into five modules:

.. list-table::
   :header-rows: 1

   * - module
     - role
   * - ``bft_gc``
     - two victim contexts, victim requests, resource arbitration, erase gate,
       events
   * - ``bft_gc_walk``
     - walks the summary units of a victim in placement order with the shared
       ``bft_sb_walk`` and issues their reads into the victim's staging half
   * - ``bft_gc_scan``
     - streams the staging half (or the map region) over the DDR client port,
       filters the words and issues GC_LOOKUPs
   * - ``bft_gc_reloc``
     - live check, GC buffer handles, relocation reads, slot placement, LOST
       entries, flip results
   * - ``bft_gc_pace``
     - watermarks with hysteresis, host credits, pool floors

Victims
-------

GC runs while the spendable count (see Pacing) is below the low watermark and
stops once it is above high, and only once I/O is enabled (``cfg_io_enable``).
Before REPLAY completes the valid counts are still being rebuilt, and a
superblock would look empty. While it runs and a context is idle, it sends
``vic_req`` with the committed policy and ``vic_req_prio`` set, so superblocks
queued for priority GC come first.

A superblock with a failed program is collected whatever the pool holds,
because its data sits on a block that already failed, and one left with no
good block is retired only at its GC erase. So GC also asks for a victim while
``prio_wait`` from ``bft_sbt`` says that the priority queue holds a
superblock. When GC is not running for space, such a request has a gain of
all ones, above any capacity, so the victim index offers only a queued
superblock and answers none otherwise (for example while that superblock is
still OPEN). The none backs requests off for 1,024 cycles like a greedy none
but never marks GC as starved. Above the low watermark the host is not paced,
so such a victim shares the NAND with the host like any victim between low
and high. GC_VICTIMS, GC_RELOCATED and GC_ERASES can therefore move while the
pool is above high.

Every request carries ``vic_req_gain``, the least number of units of the
nominal superblock capacity that a victim must free. It is a share of the
capacity plus the summary units (one a page), which are part of the nominal
capacity but never hold data:

.. list-table::
   :header-rows: 1

   * - state
     - share
     - gain on 512 units (4 pages)
   * - normal
     - a sixteenth
     - 36
   * - host let in and silent for 4,096 cycles
     - a half
     - 260
   * - pacing holds the host back for 512 cycles with the pool at or below
       the GC floor plus one
     - a sixty-fourth
     - 12

The victim index answers none when the lowest count of the best bucket leaves
less than that gain. Priority and named victims skip the check, because a failed
superblock or a drain must be emptied whatever it holds. A victim that frees a
few units costs nearly a whole superblock of GC stream and the padding of its
last group, so GC would otherwise keep moving full superblocks after the host
stops, and never reach a quiet point. A cost-benefit request that is turned
down is asked again at once as greedy, because the cost-benefit ranking can
put a fuller bucket first. A greedy answer of none backs requests off for
1,024 cycles, so GC idles and looks again once host writes or trims have
lowered some counts. The half share lets GC come to rest soon after the host
stops, so the closing audit of a test finds a quiet point, while a host that
is held at the floor still gets every victim that frees a few units.

Near the GC floor we start at most one victim with units to move. While the
other context holds such a victim and the pool is fewer than three
superblocks above the GC floor, the free context asks with a gain of exactly
the nominal capacity and without priority, so the victim index offers only a superblock
of its lowest count class (below 8 valid units with 512-unit superblocks).
Both victims could otherwise wait for a GC stream superblock that the pool no
longer has, with an empty superblock queued behind them that needs no stream
room at all. A turned-down request of this
kind backs off like any other but does not mark GC as starved.

There are two victim contexts, one per half of the GC staging area, so one
victim can read its summary and be scanned while the other waits for its last
relocations and its erase. There is one scan engine, so a context asks for a
new victim only once the other context has left its summary walk and scan.
A victim taken earlier would only wait for the engine, held out of the pool
and chosen before the host had overwritten more of it. Priority victims and the
empty victims near the GC floor (above) are asked for at any time.

Each context keeps its superblock, the cold flag, and three counts: summary
reads in flight, lookups in flight and relocations not yet resolved. The
walker, the scan engine, the read fence and the erase port each serve one
context at a time, context 0 first.

A victim goes through these steps:

.. list-table::
   :header-rows: 1

   * - step
     - leaves when
   * - bad-map read of the superblock that holds the summary (``gbad``, a
       held request answered by ``gbad_done``)
     - done pulse
   * - summary walk
     - every summary unit has been issued
   * - summary wait
     - every summary read has its status
   * - CLEAN_ALL (map scan only)
     - its result comes back
   * - scan
     - every word has been examined, or ``vzero`` came
   * - drain
     - no lookup is in flight and every relocation resolved, and then
       ``vzero`` came (to the fence), the victim is a drain victim (to its
       release) or the count has not been settled yet (to the settle)
   * - settle
     - the decrements of the relocations have reached ``bft_sbt``, see
       Summary safety net
   * - fence and journal
     - ``rfence_done``, then ``jrnl_durable_count`` reaches the append count
       taken at the fence request
   * - erase
     - ``gce`` is taken

A victim whose count is zero at selection goes straight to the drain step. A
``vzero`` during the scan stops it early, since a victim with no valid units
has nothing left to find.

Summary safety net
------------------

A summary that was lost, is stale or was overwritten can list fewer units
than the victim holds. The lookups then find nothing more, the relocations
resolve and the count stays above zero, so without a check the victim would
wait in its drain step for ever. We settle the count instead. Once no lookup
is in flight and every relocation has resolved, the context moves to the
settle step and does three things:

#. It takes a mark, the running count of entries that ``bft_wbuf`` has
   queued for its count port (``wcnt_pairs_in``). A flip result enters that
   queue two cycles after it leaves the map cache, the same cycle in which
   ``bft_gc`` counts the relocation as resolved, and the mark is taken at
   least two cycles later, so it covers the decrement of every relocation of
   the victim.
#. It waits until ``bft_wbuf`` has sent every entry up to the mark
   (``wcnt_pairs_out``), and until no LOST decrement waits on ``gcnt``. Both
   counts are 16 bits and are compared by their difference.
#. It waits eight more cycles. A decrement that ``bft_sbt`` has taken is in
   the table three cycles later and raises ``vzero`` two cycles after that.

A ``vzero`` during the settle sends the victim to the fence as usual. If the
count is still above zero at the end, the summary missed some units, unless
the host still holds some of them. A unit that the host overwrote keeps its
count until the write-buffer slot that replaced it flips, and that can be
long after our last relocation. So each context keeps a flag that is set when
a lookup returns a slot (BUFRES) or a relocation or LOST CAS fails. A summary
pass sees the slot of every held unit that the summary lists, and a map scan
sees every slot, because it finds the slot itself in the map region.

.. list-table::
   :header-rows: 1

   * - victim
     - flag
     - next
   * - summary pass
     - clear
     - map scan, which pulses ``BFT_GEV_SUM_SCAN`` like an uncorrectable
       summary
   * - summary pass
     - set
     - once ``bft_wbuf`` has queued a count entry since the last pass
       started, or after 4,096 cycles, a second pass over the summary in its
       staging half, with the flag cleared, then the settle again
   * - map scan
     - clear
     - a count that no map entry explains. ``a_map_scan_empty`` fails in
       simulation, and the victim waits in the drain step for ``vzero`` as
       before
   * - map scan
     - set
     - waits in the drain step for ``vzero``

A second pass reads no NAND and relocates nothing, because an entry that has
left the victim never comes back, so it earns no host credits. It only looks
for slots that have flipped since. Every flip, and every drop of a slot whose
previous value is a NAND address, queues a count entry, so a pass started
before any new entry would mostly find nothing new. A trim that drops a slot
over an unmapped entry queues nothing, which is why the wait also ends after
4,096 cycles. Once the host's slots with units of the
victim have flipped, the count reaches zero and ``vzero`` ends the pass. A
pass can also see slots that hold units of other superblocks, so under steady
host writes a summary that missed units may need several passes before one
sees no slot. If the pool falls to the reserve, pacing stops the host, its
partial groups are padded, and the next pass finds no slot.

A drain victim goes to its release as before, whatever its count. A trim
decrement leaves ``bft_trim`` a few cycles after the unmap, and a trim that
lands between the last lookup and the settle can send a summary victim to a
map scan it did not need. The map scan then finds nothing and the victim
waits for ``vzero``.

Summary walk
------------

Summary unit k holds the P2L words of page k and sits k positions after
summary unit 0 (``vic_rsp_sum_pua``) in placement order: page by page, every
good die in die order, every good plane, units 0 to 3. The order is that of
the superblock that holds unit 0, named by the block field of the address. That
is the victim itself for a summary written at its close, or a map/journal
superblock for a summary written again, whose units are one contiguous run of
that superblock. We read that superblock's bad map, and blocks marked in it
and dies and planes past the geometry are skipped, exactly as ``bft_alloc``
stripes. The walker issues one read per summary unit with
``gcr_kind`` = DDR and reference = staging unit address + k, where the
staging half h starts at unit address ``P2L_BASE`` + 0x10000 + h x 0x1000.
Its op id is {GC_READ, 1, h, k[10:0]}, and at most 32 summary reads of a
victim are in flight.

For example, with 8 dies, 4 planes, plane 1 of die 2 bad and summary unit 0 at
die 7, plane 3, page 15, unit 2, summary unit 1 is unit 3 of the same plane
and summary unit 2 is die 0, plane 0, page 16, unit 0.

A victim without a summary address (``vic_rsp_sum_ok`` low) goes to the map
scan at once. An uncorrectable summary read turns the victim into a map-scan
victim once every summary read is back, and so does a summary that misses
units (see Summary safety net). Every victim that starts a map scan pulses
``BFT_GEV_SUM_SCAN``, which the SUMMARY_SCANS counter counts.

The summary is what keeps GC cheap after a power cut. At the default geometry
(64 dies, 4 planes, 1,024 blocks, 2,304 pages) a superblock holds 2,359,296
units, and its P2L comes from one of two places:

.. list-table::
   :header-rows: 1

   * - source
     - NAND reads
     - DDR beats streamed
     - cycles at one beat a cycle
   * - summary, 2,304 units of 4 KiB
     - 2,304 (32 in flight, about 144,000 cycles at tR = 2,000)
     - 294,912 (9 MiB)
     - about 0.3 million, 0.5 ms at 575 MHz
   * - map scan of the whole L2P (1.875 Gi entries, 7.5 GiB)
     - none
     - 251,658,240
     - about 252 million, 0.44 s at 575 MHz, plus a CLEAN_ALL

So the map scan costs about 850 times the summary read for every victim, and
it also holds the shared AXI read channel for its whole length. Both are
followed by the lookups of the units that pass the word filter, at most one a
cycle, which the two sources share.

Scan
----

The scan engine asks for 16-beat bursts on the s3 client port only while its
64-beat buffer has room for the whole burst, so read beats are always taken
and a stalled map cache can never hold the shared AXI read channel. It
examines one 32-bit word a cycle.

In a summary scan word n of the staging half is the P2L word of position
n = {page, die, plane, unit}. A word is looked up unless bit 31 is set (pad
0xFFFFFFFF, map/journal 0xFFFFFFFE and any other marker), the position lies
outside the geometry, or the GMI lies past the map region, which ends at the
user capacity rounded up to whole extents. In a map scan word n is the map
entry of GMI n, read from ``L2P_BASE`` after a CLEAN_ALL, and it is looked up
when it is a NAND address in the victim inside the geometry, or a write-buffer
slot (BUFRES). A slot is never live, and its lookup only tells the safety net
that the host may still hold a unit of the victim.

Each lookup is a GC_LOOKUP with context {0, h, position}. A lookup is issued
only while the lookups in flight plus the units waiting for a handle leave
room in the 32-entry live queue, so ``gc_mres_ready`` is tied high outside
reset and the result stream never waits on GC.

Relocation
----------

A lookup result whose old value equals the position's own PUA is live and
enters the live queue. The head of the queue takes a GC buffer handle
(``GC_BUF_BASE`` + i, i below ``GC_BUF_COUNT`` and at most 256) and is read
with op id {GC_READ, 0, i}. The next handle is taken from the pool a cycle
ahead and waits in a register with ``GC_BUF_BASE`` already added, so a unit
that finds no handle waiting starts its read one cycle after a handle frees.
The register adds the current ``GC_BUF_BASE`` again in every cycle until the
read leaves, because the first handle is taken right after reset, before
firmware writes the base.
Every read status is taken at once into a 256-entry status queue, because a
status held back at ``gst`` would block every later status of its channel in
``bft_sched``. The slot is taken only
once the read is back OK, because ``gslot`` has no return path. The unit then
takes a slot on ``gslot`` into a two-entry place queue and in a later cycle
sends ``gsinit`` from its head (slot, GMI, handle, expected PUA = the victim
address, cold = the victim's ``vic_rsp_cold``). ``gslot_ready`` looks at the
room of that queue only, never at ``gsinit_ready``, and the buffer handle is
formed from ``GC_BUF_BASE`` as the slot is taken. The victim and handle of the
slot go into a 4,096-entry slot table, written from registers in the cycle
after ``gsinit``. The flip result that reads it comes many cycles later. Each
of these stages takes one unit a cycle.

When the slot's flip CAS comes back on the result stream (client WBUF,
context bit 23), the slot table gives the handle, which returns to the free
list, and the victim's relocation count drops by one, whether the CAS landed
or failed because the host replaced the entry meanwhile.

An uncorrectable read sends a GC_CAS of the entry to LOST, expecting the
victim address, with the handle in the context. Its result frees the handle
and resolves the unit. If the CAS succeeded the victim's count drops through
``gcnt`` and GC_LOST counts it.

Erase gate
----------

Ordering rule 6 is kept like this. The victim is closed and no slot flips
into it (``bft_sbt`` only lets a superblock with no pending flips into the
victim index). ``vzero`` says the count is zero, and the relocation count says
that no GC slot still expects a PUA in the victim. GC then takes
``jrnl_append_count``, pulses ``rfence_req`` and waits for ``rfence_done``, so
every host read translated to the victim has reached its die queue, waits
until ``jrnl_durable_count`` reaches the taken count, and sends ``gce``.

Pacing
------

Pacing works on the free count less ``host_need``, the superblocks that host
units already admitted still have to take (see the host deficit in the
allocator document), plus one while the map/journal stream holds its next
superblock (``mj_parked``). We call it the spendable count. The parked
superblock is the map/journal reserve, and it counts inside the GC_TUNE
reserve whether it is still in the pool or already taken, so taking it does
not raise the reserve by one. A unit is admitted only
while the spendable count is above the reserve, or while ``host_fit`` says
that every host stream in use has room for it in its open superblock, so an
admitted unit never waits for a superblock that GC must free first. The
watermarks are kept above the floors: the reserve is at least 2, low at least
reserve + 2 and high at least low + 1. GC runs while the spendable count is
below low and stops once it is above high. Both sides look at the same count,
so the host can never be held at the reserve while GC rests on a raw pool
above high. A host stream that owes a superblock but sends nothing more keeps
GC running only while victims pass the gain check.

Pacing sees an admission about six cycles late, because ``host_need`` is
three cycles behind the counts and the spendable count and its compares add
more. In those cycles a unit can reach every host context that has run out of
room (or has never been used), and each such unit costs a whole superblock at
once. ``host_owe`` from ``bft_alloc`` counts those contexts. While the
spendable count is above ``host_owe`` + 1, units are admitted as the table
below says. Otherwise we count each unit admitted in the last ten cycles as if
it had taken a superblock, and admit another only while the spendable count
stays above that count plus two, so GC can still take a superblock above its
floor whichever contexts the admissions reach. One unit is always let in once
the last has shown in the count. While the map/journal stream holds a parked
successor the bound is one higher, because the spendable count holds that
superblock as free and the stream opens it without a take. For example, after
a DIE_RETIRE has padded all four host streams to their close at a spendable
count of 4, two units can be let in every ten cycles until GC has raised the
count to 6. Holding the host back altogether, or letting it in one unit at a
time, would keep the pool above the reserve in steady traffic, so GC would
run between higher levels and WA would rise.

A drain victim of a DIE_RETIRE moves units off the retired die and frees
nothing until GC later takes the drained superblock, so it is paced like host
writes. ``bft_gc`` sends it only while the spendable count is above the
reserve plus one (``drain_room``), so a GC stream superblock it takes leaves
the reserve in the pool, or while GC is starved, since then no victim for
space would use the room. While a drain victim waits for that, the host is
held back too, because at the capacity limit host writes keep the pool at
the reserve and the drain would never start. GC runs meanwhile, since the
count is below low.

.. list-table::
   :header-rows: 1

   * - spendable count
     - host
   * - at or above low
     - no pacing
   * - above reserve, below low
     - while a victim earns credits (its summary walk or scan runs, or
       lookups are in flight) a host unit needs one credit, and each
       relocated unit earns credits by the free fraction of its victim. With
       no victim earning the host runs, since nothing could earn credits
   * - at or below reserve
     - only units that fit in the open host superblocks (``host_fit``), on
       credits as above. Otherwise stopped, unless GC is starved (below)

The earn rate is set when a victim is chosen. Its valid fraction f, in
sixteenths of the nominal superblock capacity, is found by four
compare-and-subtract steps, and a constant table gives (16 - f - 1/2) / (f +
1/2) host units per relocated unit, in sixteenths, at most 255. A victim at
one quarter valid earns about 2.6 host units per relocated unit. Credits
reset to zero above low. ``pace_spend`` is the ``wslot`` transfer.

GC is starved when a greedy request found no victim that passes the gain
check and no victim of its own is in flight. The room GC could free is then
locked in open superblocks, mostly the host streams' own, and only host writes
that fill them and let them close can bring it out. So while GC is starved
the host runs as long as the pool holds at least two superblocks above the GC
floor (see below), which still leaves one for a GC stream once a closed
superblock is worth moving. The first
victim GC takes ends the starved state and puts the reserve back.

A unit that fits in the room of its open superblock takes nothing from the
pool, and it lowers the counts of the victims it overwrites. Without it, a
pool at the reserve with every victim compacted could not rise again: GC
would move nearly full victims and free about what it uses.

The floors given to ``bft_sbt`` are 1 for host takes and ``host_need`` + 1
for GC takes, or ``host_need`` alone while the map/journal stream already
holds its next superblock (``mj_parked`` from ``bft_alloc``). The map/journal
stream may take the last superblock. Host takes only ever serve admitted
units, which the spendable count already counted, so GC leaves them their
superblocks, and the last one stays with the map/journal stream unless that
stream has its successor in hand.

``pace_stop`` rises once pacing has held the host back for 512 cycles, and
``bft_alloc`` then pads the partial host groups as soon as every admitted
host unit is placed. ``gc_pad`` rises once a victim waits for the flips of
its last relocations and for 256 cycles no relocation has been on its way.
A relocation is on its way while a context has lookups out, is in a summary
pass (a second pass included) or has relocation reads not yet placed. It pads
the partial GC groups, which no further victim would fill, and is the only
padding that GC groups get in service. ``gc_quiet`` has a bit for each GC
stream (hot, cold) that rises once for 256 cycles no relocation has been on
its way to that stream. ``bft_alloc`` pads a GC stream that was open when the
retired-die mask changed only while its bit is high.

PACE_STALLS counts the cycles in which a host unit waits for pacing alone.
``pace_wait`` from ``bft_cmd_in`` says that the head of the write queue is
clear and a slot and an UPDATE queue entry are free, so the unit would take
its slot if ``pace_allow`` were high. A cycle with pacing off and no unit
waiting (after reset, or between bursts) is not counted.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - bundle
     - kind
     - use
   * - ``vic_req``, ``vic_rsp``
     - valid/ready, pulse
     - victim choice
   * - ``prio_wait``
     - level
     - a superblock waits for priority GC
   * - ``vzero``
     - pulse
     - a victim's count reached zero
   * - ``gbad``
     - held request, done pulse
     - bad map of the superblock that holds the victim's summary, taken in
       the done cycle
   * - ``gcnt``
     - valid/ready
     - one valid-count decrement for a LOST entry
   * - ``gce``
     - valid/ready
     - erase the emptied victim
   * - ``floor_host``, ``floor_gc``
     - level
     - pool floors
   * - ``gslot``, ``gsinit``
     - valid/ready
     - write-buffer slot and its fill
   * - ``gc_map``
     - map operation
     - GC_LOOKUP, GC_CAS to LOST, CLEAN_ALL
   * - ``gcr``, ``gst``
     - valid/ready
     - summary and relocation reads and their status
   * - s3 DDR client
     - reads only
     - staging and map region
   * - ``rfence``
     - pulse, pulse
     - host read fence
   * - ``wcnt_pairs_in``, ``wcnt_pairs_out``
     - 16-bit counts
     - entries queued for, and sent on, the count port of ``bft_wbuf``
   * - ``pace_allow``, ``pace_spend``, ``pace_stop``
     - level, pulse, level
     - host pacing
   * - ``pace_wait``
     - level
     - a host unit would take its slot but for pacing, from ``bft_cmd_in``
   * - ``host_need``, ``host_owe``, ``host_fit``, ``mj_parked``
     - level
     - host deficit and the parked map/journal successor, from ``bft_alloc``
   * - ``gc_pad``
     - level
     - pad the partial GC groups
   * - ``gc_quiet``
     - level, one bit per GC stream
     - nothing on its way to the stream, which may then be padded for a
       retired die
   * - ``gc_events``
     - pulses
     - VICTIM, RELOCATED, CAS_FAIL, LOST, PACE_STALL, ERASE, SUM_SCAN (a
       victim starts a map scan)

Checks
------

``dv/sva/bft_gc_check.sv`` asserts the erase gate (empty, no lookup or
relocation in flight, journal durable), distinct victims, counts that never
go below zero, a map-scanned victim that settles empty (``a_map_scan_empty``), the bad-map request holding until its done pulse, the live
queue bound, the beat buffer room, and the handshakes of every output. It
also checks that no flip result reads the slot table entry that its delayed
write is still holding.

Results
-------

.. list-table::
   :header-rows: 1

   * - figure
     - value
     - make target
   * - block WA, randwrite, 2 fills, seed 11, greedy and cost-benefit
     - not measured: the runs stop on a NAND model check (a PROGRAM sent to
       a busy die) at cycle 729,507, before the pool runs low
     - ``make measure-wa``
   * - pool_exhausted (tR 500, tPROG 800, tBERS 2,000)
     - passes: every one of the 32,768 host writes completes at the pool
       floors and the closing audit is clean at cycle 1,309,173 (14,101
       mapped units)
     - ``make test-top``
   * - gc_race (seed 31), gc_tune_traffic (seed 34)
     - pass: GC comes to rest after the host stops and the closing audit
       finds a quiet point
     - ``make test-top``
   * - dr01_pacing_stop (seed 35)
     - fails: host writes stall at the reserve after 7,588 units while the
       open superblocks hold the dead units (see Limits)
     - ``make test-top``
   * - gc_program_fail (seed 32)
     - passes: the failed superblock is erased by priority GC and the audit
       is clean at cycle 130,870
     - ``make test-top``
   * - gcprio_pool_full (seed 1)
     - passes: one PROGRAM_FAIL on a two-plane data superblock with FREE_SBS
       at 41 or more against a low watermark of 4. The superblock closes
       with 147 valid units and is erased 17,770 cycles later (the test
       allows 100,000), and the audit is clean at cycle 122,293
     - ``make test-top``
   * - pfail_retire (seed 1)
     - passes: superblock 5 loses both blocks, priority GC empties it with
       the pool far above low, its GC erase retires it and CAP_LIMIT is the
       8,112 that the capacity rule gives (cycle 157,727)
     - ``make test-top``
   * - gc_checkpoint (seed 33), dr18_fail_queued (seed 38)
     - pass
     - ``make test-top``
   * - gc_summary_missing (seed 95)
     - passes: the summary units of the odd pages of superblock 14 read as
       erased, so its summary lists 4 of its 8 live units. The settle sends it
       to one map scan (SUMMARY_SCANS + 1), every LBA reads back and the audit
       is clean at cycle 208,362
     - ``make test-top``
   * - wl_grown_bad (seed 62)
     - passes at cycle 303,352
     - ``make test-top``

These are single runs of the tests with the listed options, not the whole
``make test-top`` list.

Timing
------

Every output leaves from a register or a few gates behind one. The summary
walker keeps the read reference as a register that counts up with the index,
and the relocation engine keeps the next GC buffer handle and its sum with
``GC_BUF_BASE`` in registers, so no adder sits in front of ``gcr_ref`` or
``gsinit_handle``. ``gslot_ready`` depends on the room of the place queue and
``gst_ready`` on reset only, so neither passes a signal of another unit
through. Two outputs still do. ``pace_allow`` is a few gates of the pacing
registers and the registered ``host_fit`` of ``bft_alloc``, since a credit
taken by a ``wslot`` transfer must be seen in the next cycle. ``vic_req_policy``
is one gate on the committed GC_TUNE policy.

``make synth SYNTH_TOP=bft_gc`` times the unit alone, with inputs arriving 40%
of the period after the clock edge:

.. list-table::
   :header-rows: 1

   * - RTL
     - worst slack (ps)
     - failing endpoints
     - worst path
   * - before the handle and reference registers
     - -346
     - 66
     - ``GC_BUF_COUNT`` through the handle choice and the ``GC_BUF_BASE``
       adder to ``gcr_ref``
   * - this tree
     - +116
     - 0
     - page count of the geometry through the word filter of the scan into
       the beat buffer count

In the whole design the worst path ending in ``bft_gc`` missed by 66 ps, and
the synthesis summary does not name it. The likeliest one took
``gsinit_ready`` of the write buffer, decoded from the map-cache result
fields, into the write enables of every bank of the slot table. That write now
goes a cycle later from registers, and ``gsinit_ready`` is now a register. The
whole design has not been synthesized again with this RTL.

Limits
------

A GC read moves one unit, so relocation on the small geometry is bounded by
8 dies / tR. At the default tR of 2,000 cycles a victim with 1,000 valid units
takes about 250,000 cycles to empty.

On the 15-superblock test geometry every superblock held out of the pool
costs the data superblocks 508 units of room. The map/journal stream holds
its open superblock, its parked successor and up to ``MJ_RECLAIM`` closed
ones (reset 1), and the parked successor counts inside the reserve. With a
reclaim limit of 2 and the successor outside the reserve, gc_program_fail
(seed 32) left the pool at 2 with two MAPJ superblocks and every closed data
superblock at 478 to 508 valid, so the host never ran again.

With four host streams on the 15-superblock geometry (dr01_pacing_stop), the
open host superblocks can hold most of the dead units. In one run they held 33
to 176 valid units each while every closed superblock held 487 to 508, so the
pool sat at the reserve. GC then moves victims that free only a few
units (the sixty-fourth share) and the host waits for about a superblock of
such gains. Only the stream that is short of room needs a superblock, but
pacing stops every stream.

``host_fit`` only knows that some stream is short of room, not which stream
the next command uses, because ``pace_allow`` is one level for every stream.
A per-stream allow at the head of the ``bft_cmd_in`` write queue would not
help much, because that queue is in order. With four streams in use the head
reaches a command of the short stream after a few commands, and from then on
every stream waits behind it as before. Letting the other streams pass would
take a queue per stream. A stream used for the first time at the reserve gets
its superblock from the GC reserve.

A DDR read error on the scan is not reported. The words of that beat are
looked up as they came, a wrong word fails the lookup compare, and a missed
live unit is found by the map scan of the safety net. A victim whose summary was
placed before a later program failure marked another block of it bad is
walked with the final bad map.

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
   * - ``bft_gc.v``
     - 1,010
     - 303
