bft_sbt: superblock table
=========================

``bft_sbt`` keeps one row per superblock (valid count, erase count, state,
close time, unclean flag), the 256-bit bad map of every superblock, and the
free pool. It hands free superblocks to ``bft_alloc``, erasing unclean ones
first, and journals erases and grown bad blocks on ``srec``.

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bft_sbt``
     - arbitration into the table pipeline, format, close time, bad-mark and
       record paths, entry reads for the debug and snapshot ports, events
   * - ``bft_sbt_table``
     - the table RAM and its read-modify-write pipeline
   * - ``bft_sbt_bad``
     - bad-map RAM, its read ports and its update engine
   * - ``bft_sbt_pool``
     - free bitmaps, find-first, the take and erase sequence, the running
       mean erase count

Table
-----

The table is ``bft_ram_1r1w`` of 1,024 x 64 bits, which the ASAP7 wrapper
tiles as eight 128 x 64 register files. One row per superblock:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 19:0
     - valid count
   * - 23:20
     - state: FREE 0, ERASING 1, OPEN 2, CLOSED 3, RESERVED 4, RETIRED 5
   * - 24
     - unclean
   * - 31:25
     - zero
   * - 47:32
     - erase count
   * - 63:48
     - close time

Every change goes through one pipeline that takes one operation a cycle. The
row is read in the issue cycle, arrives in stage one and is modified and
written in stage two. A second operation on the same superblock within two
cycles would read a stale row, so stage one takes the row from stage two (the
value being written) or from the row written the cycle before instead of the
RAM. A run of updates to one superblock therefore costs one cycle each and
loses none.

The operations, in arbitration order, are: CLOSE from ``close`` (state
CLOSED, close time), the steps of a take (TAKE, ERASED, RETIRE), an entry
read, and the count updates. ``wcnt`` (increment, or decrement with
``wcnt_dec``) and ``tcnt`` (decrement) share the remaining slots round
robin, so each gets at least every other cycle under load. A count saturates
rather than wrap, and the bound checker fails an increment at the maximum or
a decrement at zero.

Rows not written since reset or the last format read as their format value,
held as a 1,024-bit live mask that reset and format clear in one cycle. After
a format the value is FREE and unclean for superblocks 1 to
``reg_geom_blocks`` - 1, and RESERVED for superblock 0 and past the geometry.
Before the first format every row reads RESERVED.

The close time is a 16-bit count of 2\ :sup:`20` cycles (about 1.8 ms at
575 MHz), from a prescaler that the ``CLOSE_SHIFT`` parameter sizes.

Format
------

``fmt_start`` from ``bft_jrnl`` waits until the table pipeline is empty and
the pool is idle, then in one cycle clears the live mask, fills the low free
bitmap with superblocks 1 to ``reg_geom_blocks`` - 1, sets the free count and
the mean to their start values, and pulses ``fmt_done`` the next cycle. Bad
maps are kept. Until the first format no superblock is free, ``take_ready``
and the count ports stay low, and ``close`` must not be used.

Free pool
---------

Free superblocks sit in two 1,024-bit bitmaps. A superblock whose erase count
is above the running mean goes into the high bitmap, any other into the low
one. A host take (``take_cold`` low) picks the first superblock of the low
bitmap, a cold take the first of the high one, and either falls back to the
other bitmap when its own is empty. Both bitmaps go through the pipelined
``bft_ffs``, two cycles.

The mean is kept without a divider. Each erase adds one to an accumulator,
and when the accumulator reaches the number of superblocks in the pool
(``reg_geom_blocks`` - 1) it returns to zero and the mean goes up by one. The
mean is therefore the floor of the total erase count over the pool size.

At this stage superblocks enter the pool only at format, with erase count 0,
so the high bitmap stays empty and cold takes use the low bitmap. The pool's
return port (superblock and erase count) is in place for the GC erase path
and is tied off in ``bft_sbt``.

A take runs as follows:

#. ``take`` is accepted when the table is formatted, the pool is idle and at
   least one superblock is free. One take is served at a time.
#. The find-first picks a superblock, its bit is cleared and the free count
   drops.
#. TAKE reads its row and sets the state to ERASING if it is unclean,
   otherwise to OPEN.
#. An unclean superblock has its bad map read. For each die below
   ``reg_geom_dies`` the good-plane mask (planes below ``reg_geom_planes``
   not marked bad) gets one erase on ``ers``, with op id {ERASE, 0, sb}, in
   die order. Dies with no good plane are skipped.
#. Each ``est`` status counts down the erases out. An ERASE_FAIL marks
   (sb, die * 4 + plane) bad and writes a BAD_BLOCK record.
#. When every erase is back, a superblock with good blocks left gets ERASED
   (erase count + 1, unclean cleared, state OPEN) and an SB_ERASE record.
   When that record has left on ``srec``, ``got`` pulses with the superblock.
#. A superblock that ends with no good block, or had none to begin with, is
   marked RETIRED, is never handed out, and the take goes on with the next
   free superblock. A take accepted when only such superblocks were free
   waits until a superblock returns to the pool.

The erase of one superblock goes to all its dies at once, so a take costs
about one erase time (tBERS) plus the walk of one die a cycle. ``est`` is
expected to carry one status per erase, with the failing plane in
``est_plane``.

``sbt_free_count`` is the number of superblocks in the two bitmaps, so a
superblock with no good block counts as free until a take retires it.

Bad maps
--------

The bad maps are ``bft_ram_1p`` of 1,024 x 256 bits (four 256 x 256 macros),
bit die * 4 + plane of row sb. ``badrd`` has the RAM whenever it asks and
returns the row the next cycle. Single-bit updates come from three places:

.. list-table::
   :header-rows: 1

   * - source
     - effect
   * - ``bad_wr`` (APB, factory list, pulse)
     - sets or clears the bit, no record; queued eight deep
   * - ``badmark`` (``bft_alloc`` after PROGRAM_FAIL)
     - sets the bit and writes a BAD_BLOCK record
   * - ERASE_FAIL in a take
     - sets the bit and writes a BAD_BLOCK record

One engine applies them as read-modify-writes, one every two cycles, which
is the fastest rate of APB writes. A read of a row with an update in the
engine returns the row with the update applied, so a ``badrd`` in the cycle
after ``badmark`` is accepted already sees the mark. Rows never written since
reset read as all good, so firmware loads only the bad blocks after reset.
Format keeps the bad maps. A factory mark is applied from the first cycle
after reset.

Records
-------

``srec`` carries 64-bit journal records from a four-entry FIFO. A grown bad
block and an erase never share a cycle: the erase record of the pool goes
first and holds ``badmark`` for that cycle.

.. list-table::
   :header-rows: 1

   * - record
     - bits
   * - BAD_BLOCK
     - [63] 0, [62:58] BAD_BLOCK, [17:10] die * 4 + plane, [9:0] sb
   * - SB_ERASE
     - [63] 0, [62:58] SB_ERASE, [25:10] new erase count, [9:0] sb

Every BAD_BLOCK record of a superblock's erase comes before its SB_ERASE
record, and ``got`` follows both, so the superblock's open record from
``bft_alloc`` always lands after them in the journal.

Entry reads
-----------

Two ports read the same entry: the debug port of ``bft_csr`` and the snapshot
port of ``bft_jrnl``, which reads all 1,024 entries during a checkpoint round.
One read sequence serves both. It issues a READ into the table pipeline, then
reads the bad map and counts its bits in two stages, and loads the answer
about eight cycles after it started:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 19:0
     - valid count
   * - 23:20
     - state
   * - 24
     - unclean
   * - 31:25
     - zero
   * - 47:32
     - erase count
   * - 55:48
     - number of bad blocks in the bad map, 255 when 255 or more
   * - 63:56
     - zero

.. list-table::
   :header-rows: 1

   * - port
     - request
     - answer
   * - debug
     - ``dbg_sbt_valid`` pulse with ``dbg_sbt_sb``; a new request waits for
       the answer
     - ``dbg_sbt_done`` pulse, ``dbg_sbt_data``
   * - snapshot
     - ``ssnap_valid`` held with a stable ``ssnap_sb`` until the answer, low
       in the cycle after it and for at least one cycle
     - ``ssnap_done`` pulse, ``ssnap_data``

A debug pulse is latched and waits for the sequence. When both ports wait, the
one that did not go last goes next, so under load the ports alternate and
neither waits for more than one read of the other (16 cycles measured).
``ssnap_valid`` is still high in the cycle of its done pulse, so the snapshot
port is blocked from its answer until valid drops. That way each valid period
is answered exactly once. Both data outputs come from one register, which
holds the last answer of either port until the next read ends.

Events
------

.. list-table::
   :header-rows: 1

   * - bit
     - pulses when
   * - ERASE_FAIL
     - an ERASE_FAIL status is taken
   * - SB_FREED
     - a superblock returns to the pool (from the GC erase path, not yet
       built)
   * - ERASE_DONE
     - a superblock's erase finishes and its erase count rises
   * - BAD_MARK
     - a grown bad block (``badmark`` or erase failure) is marked

Reset
-----

The synchronous reset clears the pool, the live masks of the table and the
bad maps and every sequence. All ready outputs are low while ``rst_n`` is
low. After reset the unit holds no free superblock until the next format
(the architecture's REPLAY), and bad maps read as all good until firmware
loads the factory list again.

Victim index (with GC)
----------------------

The GC victim index and the erase gate of ordering rule 6 come with
``bft_gc``. We plan them like this:

* Buckets by valid count: 16 thresholds from the nominal superblock capacity,
  finer near empty, and 4 age classes from the close time. Each (valid, age)
  bucket is one 1,024-bit bitmap with a bit per CLOSED superblock, and a
  64-bit occupancy vector has a bit per non-empty bucket.
* The count pipeline's stage two compares the new count with the bucket
  thresholds and moves the superblock's bit when the bucket changes, one
  bitmap write a cycle. A background sweep walks the table one row a cycle and
  moves superblocks whose age class changed.
* Selection: greedy takes the first occupied bucket by valid count, and
  cost-benefit takes the first occupied bucket of a constant ranking of
  (valid, age) buckets. Either then runs ``bft_ffs`` over that bucket's bitmap,
  so a victim is found in a fixed number of cycles with no divide.
* Interface to ``bft_gc``: ``vic_req`` (valid/ready, policy) and ``vic_rsp``
  (pulse, superblock, valid count); ``gc_erase`` (valid/ready, superblock)
  asks for the erase once the count is zero. The erase waits for the gate of
  rule 6 (count zero, no live GC slot expecting a PUA in it, the journal
  durable up to the tail taken when the count reached zero), runs as in a
  take and returns the superblock to the low or high bitmap through the
  pool's return port, pulsing SB_FREED.

Checks
------

``bft_sbt_check`` is bound to the unit and checks the valid/ready rules on
``wcnt``, ``tcnt``, ``take``, ``badmark``, ``ers``, ``est`` and ``srec``;
no count increment at the maximum or decrement at zero, and no erase count
wrap; counts only for superblocks inside the geometry; ``got`` never for
superblock 0 or past the geometry; a take only with a free superblock; the
erase op id; ``close`` only after a format; ``fmt_done`` a single pulse;
``fmt_start`` only while the pool is idle; no lost ``bad_wr`` pulse; and
for entry reads the snapshot request rules, one-cycle answers, never both
ports answered at once, an answer only to an open request, and exactly one
answer per snapshot valid period.

Testbench
---------

``dv/unit/sbt`` holds a C++ Verilator testbench run with ``make unit-sbt``,
built with assertions on and run from random initial state. Its model keeps
every row, the bad maps and the free set, predicts the erases of each take
from the bad map and the geometry, the records in order and the debug word
of every superblock, which each test compares for the whole geometry at its
end. The erase responder stalls ``ers``, delays ``est`` and can fail any
erase.

.. list-table::
   :header-rows: 1

   * - test
     - what it does
   * - before_format
     - no take, no free superblock and a held count update before the first
       format, RESERVED rows; the update is taken after format
   * - counts
     - 60,000 cycles of random increments and decrements on both ports, 70%
       on three superblocks so updates hit one superblock back to back, with
       closes
   * - pool
     - factory bad blocks (one superblock with no good block in the
       geometry), every superblock taken until the pool is exhausted, with
       host and cold takes and stalls on ``ers``, ``est`` and ``srec``
   * - erase_fail
     - ERASE_FAIL on every die of one superblock and one die of another; bad
       map, records, events and the superblocks handed out with fewer blocks
   * - retire_on_fail
     - every erase of a superblock fails; it is retired and the take moves on
   * - badmark
     - grown marks with a bad-map read right after each, records under
       ``srec`` stalls
   * - reset_midtraffic
     - three resets under count and take traffic, a factory mark in the
       first cycle after each, then format and audit
   * - snapshot_port
     - three passes of snapshot reads over 64 superblocks beside 300 debug
       reads and count traffic on three superblocks (count field masked for
       those), then both ports saturated on a quiet table: every answer
       exact, no port answered twice in a row while the other waits, and
       each wait at most 30 cycles

The snapshot requester keeps valid low for one to three cycles after each
answer and fails any answer it did not ask for.

Results at seed 11 (also run with seeds 1 to 3): all eight tests pass. The
count test applies 59,966 updates, the pool test hands out 22 superblocks
with 131 erases, and in snapshot_port the longest saturated wait is 16 cycles
for the debug port and 15 for the snapshot port.
