Wear leveling and die drain (bft_wl)
====================================

``bft_wl`` evens out erase counts, counts grown bad blocks and retired
superblocks, and runs the drain of a retired die. It keeps no table of its
own. Everything it knows about the superblocks comes from a tap on the
background age sweep of ``bft_sbt``, which reads one table row every eight
cycles or so and visits every superblock in index order, so we see a fresh
copy of each row once per sweep pass (about 1,000 cycles on the small
geometry and 8,000 on the default one). The work itself is done by
``bft_gc``: we only name victims.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - bundle
     - kind
     - content
   * - ``reg_wl_threshold``, ``reg_wl_enable``, ``reg_wl_rate``
     - level
     - WL_CTRL and WL_RATE
   * - ``swp``
     - pulse
     - one row of the age sweep: ``sb``, ``state``, ``ecount``, ``close``
       (close time)
   * - ``grown_bad``, ``sb_retired``
     - pulse
     - a block was marked bad after a program or erase failure; a superblock
       was retired for too few good blocks
   * - ``retire_mark``
     - pulse
     - ``bft_alloc`` handed the table a mark of a retired plane, so the
       ``grown_bad`` pulse of the next cycle is not counted
   * - ``ret_chk``
     - pulse, then done pulse
     - ``bft_cfg`` asks whether a DIE_RETIRE of die ``ret_chk_die`` may
       commit; the answer is ``ret_chk_status``
   * - ``ret_commit``, ``ret_load``
     - pulse
     - set the die of ``dret_die`` in the retired mask at the epoch flip
       (replayed records too); replace the mask from the config snapshot
   * - ``retired_mask``
     - level
     - the retired-die mask, to ``bft_gc``, ``bft_jrnl`` and RETIRED_LO/HI
   * - ``dret``
     - pulse
     - DIE_RETIRE of ``dret_die`` has committed (not sent for a replayed
       record)
   * - ``open_clear``
     - level
     - no superblock that was open when the retired-die mask last changed is
       still open
   * - ``drain_busy``, ``drain_done``
     - level, pulse
     - a drain runs; the drain has finished (the completion is posted then)
   * - ``wlv``
     - valid/ready, then pulse
     - named victim ``wlv_sb`` for ``bft_gc``. With ``wlv_drain`` set only
       the units on retired dies are relocated. ``wlv_done`` answers every
       request, with ``wlv_taken`` low when ``bft_sbt`` refused the
       superblock
   * - ``drain_unit``
     - pulse
     - one unit relocated by a drain
   * - ``jdr``
     - held request, done pulse
     - map/journal part of the drain of ``jdr_die``
   * - status
     - level
     - ``wl_spread``, ``drain_done_flag``, ``drain_die``, ``drain_left``
   * - ``wl_events``
     - pulses
     - WL_MOVE, GROWN_BAD, DRAIN_UNIT, SB_RETIRED, DRAIN_DONE

Only one named request is outstanding at a time. It stays valid until
``wlv_ready`` and the next one is not raised before its ``wlv_done``.

Static wear leveling
--------------------

The sweep always starts at superblock 0, which is reserved, so the row of
superblock 0 ends one pass and starts the next. During a pass we keep the
lowest and the highest erase count over the rows that are not RESERVED,
RETIRED or MAPJ, and the coldest CLOSED superblock: the lowest erase count,
and among equal counts the oldest close time. MAPJ rows are left out because
a closed map/journal superblock keeps its erase count until the next REPLAY
and would hold the spread up for good. Close times are compared by their
16-bit wrapped difference, as the table does when it ages rows. At the end of
the pass the spread (highest minus lowest) is loaded into WL_SPREAD and
compared with the threshold in the next cycle.

A nomination is made when the spread of the last whole pass is above the
threshold and the coldest CLOSED superblock of that pass lies more than the
threshold below the highest count (otherwise moving it gains nothing, for
example when the lowest count belongs to a FREE superblock), WL_CTRL enable is
set, REPLAY has completed, no drain runs, no named request is outstanding and
the rate timer has run down. The timer is
loaded with WL_RATE at every nomination and counts down once a cycle, so two
nominations are at least WL_RATE cycles apart. A nomination is used once: the
next one waits for a fresh pass. For example, with the default threshold of
64 and a pass that sees erase counts from 3 to 70, the spread is 67 and the
coldest CLOSED superblock of that pass (say superblock 17 with 3 erases) is
named. ``bft_sbt`` takes it only if it is still CLOSED with no pending flip.
If it has changed in the meantime the answer is ``wlv_taken`` low, nothing
is counted, and the rate timer is cleared, because nothing was moved and the
next pass should be free to name another superblock. A taken one is
relocated in full through the cold GC stream and counted in WL_MOVES when
``wlv_done`` comes. ``bft_gc`` holds a wear-leveling
victim back while GC runs for space (from below GC_TUNE low until above high),
because both GC contexts are needed then, and sends it once the pool has
recovered. A drain victim frees nothing until GC takes the drained
superblock, so it is paced like host writes instead: it is sent only while
the spendable count of GC pacing is above the GC_TUNE reserve plus one, so
that a GC stream superblock it takes leaves the reserve in the pool, and the
host is held back while it waits (see the GC unit's Pacing).

The free pool hands out by erase count (see the superblock table's Free
pool): host, hot GC and map/journal takes get the least worn free
superblock class and the cold GC stream the most worn. ``bft_gc`` sends a
named victim's units to the cold stream, so the cold data we move lands on
the most worn free superblock, and the superblock we empty goes back to the
pool below the mean, where the next host take picks it up.

Bound on the spread
~~~~~~~~~~~~~~~~~~~

The spread we promise is counted over the superblocks that hold host or GC
data or are free. It uses these quantities:

.. list-table::
   :header-rows: 1

   * - symbol
     - meaning
   * - T
     - the WL_CTRL threshold
   * - R
     - WL_RATE, in cycles
   * - P
     - the longest sweep pass, at most 40 x GEOM_BLOCKS cycles, because the
       sweep asks for a table slot every eight cycles and forces one after
       waiting 31
   * - E
     - the fewest cycles between two erases of any one of those superblocks
   * - n
     - the most superblocks that share the lowest erase count while the
       spread is above T

With wear leveling enabled, the spread stays at most

   T + 2 + floor(((n + 1) x (R + P) + P) / E)

provided that n x (R + P) is at most E and that every wear-leveling victim is
erased within R cycles of its nomination. The first condition says that one
round of nominations, one for each superblock at the lowest count, fits
between two erases of the hottest superblock. Otherwise the lowest count
climbs more slowly than the highest and no bound holds. The second fails when
``bft_gc`` holds the victim back for a long time while GC runs for space.

The bound follows from the time the lowest count needs to rise by one. When
the spread first passes T it is T + 1. The pass that shows this ends at most
2P later, and the rate timer can hold the first nomination for up to R more.
The n superblocks at the lowest count are then named one by one, at least R
apart and each after a fresh pass, and each is erased within R of being
named. That takes at most (n + 1) x (R + P) + P cycles, in which no
superblock is erased more than floor(((n + 1) x (R + P) + P) / E) + 1 times,
so the highest count rises at most by that. The erase of the worn free
superblock that takes the moved cold data is one of those erases. Once the
lowest count has risen, the next round starts from a spread no wider, because
by the first condition the highest count climbs no faster.

For example, wl_static_skew runs T = 4 and R = 1,024 cycles on the
20-superblock test pool (P at most 800 cycles). Its hot writes erased no
superblock twice within 9,210 cycles, and at most two superblocks shared the
lowest count, so n x (R + P) = 3,648 is below E and the spread must stay at
most 4 + 2 + floor((3 x 1,824 + 800) / 9,210) = 6. With WL_RATE at its reset
value of 262,144 the same workload breaks the first condition many times
over, so the bound does not apply to it.

Map/journal superblocks are outside the bound, because a closed one keeps
its erase count until it is reclaimed.

Retired dies in the allocator and the table
--------------------------------------------

``bft_alloc`` leaves the planes of every die in the mask out when a superblock
opens, so no group is ever built there. Once the open has committed, its opener
marks those planes bad in the table one at a time (BAD_BLOCK records are
journaled for them as for any mark), so the summary walk of ``bft_gc`` and the
erase see the layout that was used, also after REPLAY. These marks raise
``retire_mark`` and are not counted in GROWN_BAD. A host or GC superblock that
is open when the mask changes is padded to its close, ahead of other
placements (a host superblock only while no admitted host unit waits for
it, a GC superblock only while no relocation is on its way to it), and
``open_clear`` is low until all of them have closed. This
costs up to one superblock of padding per open stream, but the drain then
finishes without host traffic. The erase of ``bft_sbt`` never erases a block
on a retired die, whatever the bad map says, because a superblock that was
closed before the commit still has good blocks there.

Grown bad blocks
----------------

``bft_sbt`` marks a block bad after PROGRAM_FAIL (through ``badmark`` from
``bft_alloc``) and after ERASE_FAIL, and retires a superblock that has no
good block left. We count both in GROWN_BAD and SB_RETIRED. A program
failure also queues its superblock for priority GC, which ``bft_alloc`` does
on ``gprio``. An erase failure needs no GC because the superblock is already
empty.

Die drain
---------

A DIE_RETIRE commits in ``bft_cfg`` at an epoch, like the other operations,
and then pulses ``dret``. We hold DRAIN_STATUS busy, and walk superblocks 1 to
blocks - 1 with a pointer that only moves forward. Each time the sweep shows
the row at the pointer we decide from its state:

.. list-table::
   :header-rows: 1

   * - state
     - action
   * - CLOSED
     - name it to ``bft_gc`` with the die filter; the pointer moves on when
       the drain of this superblock is done, and stays when ``bft_sbt``
       refused it (pending flips), so the next pass tries again
   * - OPEN
     - wait while ``open_clear`` is low, because a superblock that was open
       at the commit holds units on the die until it closes; skip once it is
       high, because every superblock opened since leaves the die out
   * - VICTIM
     - wait, because GC is relocating it in full and will erase it
   * - FREE, ERASING, RESERVED, RETIRED
     - skip, nothing live
   * - MAPJ
     - skip here, because the map/journal part of the drain covers it

For a drain victim, ``bft_gc`` walks the P2L as usual but relocates only
units whose PUA lies on a die of the retired mask. When every lookup and relocation of
the victim has resolved it returns the superblock to CLOSED without erasing
it, or erases it normally if its count reached zero. A superblock that is
also picked by ordinary GC while the drain runs is simply relocated twice
over; the relocation CAS makes the second copy dead.

After the last superblock, and once ``open_clear`` is high, the map/journal
part runs (``jdr``): ``bft_jrnl`` finishes a checkpoint round that rewrites
every map page off the die and
reports when both valid roots lie on other dies. Then ``drain_done`` pulses,
DRAIN_STATUS shows done, the DRAIN_DONE interrupt is raised and ``bft_cfg``
posts the completion.

Reads of units that have not moved yet still go to the retired die, so the
die must stay readable until the drain is done.

A power cut can stop a drain half way. The retired mask comes back with the
config snapshot or the replayed DIE_RETIRE record, so when REPLAY completes
with a mask that is not zero we start a drain by ourselves, reporting the
highest retired die in DRAIN_STATUS. Because the filter is the whole mask,
one drain covers every retired die. It posts no config completion, since the
one that was waiting was lost with the cut. A drain that had finished before
the cut is repeated and moves nothing, at the cost of one P2L walk of every
CLOSED superblock.

DIE_RETIRE checks
-----------------

``bft_wl_retire`` keeps the retired mask and answers the checks of
``bft_cfg`` in this order: BAD_ARG when the die is not below the die count,
BAD_STATE when it is already retired, NO_CAPACITY when fewer than two dies
would be left or USER_CAPACITY is above the raw units of the dies left
(dies left x planes x blocks x pages x 4), and BUSY while a drain runs.
``bft_cfg`` itself answers BAD_STATE before REPLAY has completed. The raw
units are built by shift and add, one multiplier bit a cycle, after the
retired dies are counted eight mask bits a cycle, so a check takes at most 29
cycles (``make unit-wl``). For example, with the small geometry (8 dies, 4
planes, 128 blocks, 16 pages) and die 3 already retired, a DIE_RETIRE of die
5 leaves 6 dies of 32,768 units each, so it passes while USER_CAPACITY is at
most 196,608.

What is built
-------------

Everything on this page is built and wired: static wear leveling, the
counters, the registers and the DRAIN_DONE interrupt, the DIE_RETIRE decode
and commit in ``bft_cfg`` with the mask in the config snapshot and record, the
drain walk, the checks and the restart after REPLAY, the named victim, die
filter and release in ``bft_gc`` and ``bft_sbt``, the mask in ``bft_alloc``
and in the erase of ``bft_sbt``, and the map/journal part (``jdr``) in
``bft_jrnl``.

A drain victim relocates only the units on one die, so its relocation reads
queue on that die and come back one at a time. ``bft_gc`` therefore pads its
partial GC groups only once every outstanding relocation of a waiting victim
has been placed. Before that rule a group was padded for nearly every unit a
drain moved, and the pool ran dry half way through a drain with no host
traffic.

Verification
------------

``make unit-wl`` runs two testbenches. ``tb_wl`` drives sweep passes over a
random table against a model written from this page: the spread, the coldest
pick, the gap rule and the rate limit on every nomination, a missing
nomination within 40 cycles of being due, the drain pointer and
``drain_left`` after every step, refused and taken drain victims, VICTIM and
OPEN rows that hold the pointer, the map/journal handshake, the event
counts (a bad mark of a retired plane must not count in GROWN_BAD), a reset in the middle of a drain followed by a drain in the first
cycle after it, and the restart after REPLAY. ``tb_wl_retire`` checks 300
DIE_RETIRE checks over five geometries, with random masks, capacities and
drain states, against the rules computed directly, and the mask after
commits, snapshot loads and reset. Both pass (6 and 1 tests). The bound
checker ``bft_wl_check`` holds the one-request rule, the map/journal
handshake and the pulses.

At the top level the DIE_RETIRE tests are wl_retire_errors and the four
dr20_retire tests (``make test-top``). wl_retire_errors passes, with every
error status and a drain without host traffic that takes about 150,000 cycles
from the DIE_RETIRE to its completion. In dr20_retire_io, dr20_retire_victim
and dr20_retire_root the DIE_RETIRE completes OK under traffic after 410,000
to 540,000 cycles and the drained die holds nothing, but the host then stops
at the pool floors (FREE_SBS 2), because every drained superblock keeps 444
valid units, which fill the data positions of a superblock laid out on seven
dies, so relocating such a victim frees nothing. dr20_retire_cut recovers the new configuration after a cut in
the middle of the drain and restarts the drain, which stops at the floors the
same way.

wl_static_skew (seed 61) writes the cold half of a 714-unit namespace once
and then rewrites the other half in bursts, with T = 4 and WL_RATE at 1,024
cycles. wl_hot_fills (seed 64) rewrites a quarter of the same namespace in
whole fills with T = 2, and audits every 16 fills. After each burst or fill
the host rests until the pool is above the high watermark, because
``bft_gc`` holds a named victim back while GC runs for space. In
wl_static_skew the rest also ends once GC has gone 4,096 cycles without a
NAND operation, since the pool can stay between the watermarks with GC
idle. Both check the
bound above at every sweep pass and pass (widest spreads 5 and 3, bounds 6
and 4, see Verification, Wear leveling). wl_grown_bad was not
run again.
