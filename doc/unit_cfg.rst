Config unit (bft_cfg)
=====================

``bft_cfg`` owns the config queue, the namespace and extent tables, the GC
tuning values and the epoch commit. It takes one operation at a time from a
four-entry queue, validates it against the committed configuration, builds the
change in the inactive bank of its tables and commits it by offering a config
record to the journal. The bank select and the epoch flip in the cycle that
record is accepted, so every command accepted from the next cycle on
translates with the new configuration. The operation completes once the
journal is durable past the record. The queue keeps accepting descriptors
while an operation is being processed, and ``s_cfg_ready`` is low only when it
holds four.

A shrink or a delete commits at once and leaves the removed LBA range flagged
as unmapping. The unmap sequencer hands that range to ``bft_trim`` piece by
piece, and when the last piece is done the unit releases the range between
two operations: it journals a release record, waits until that record is
durable and only then returns the extents to the free bitmap. No commit waits
for a command.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bft_cfg``
     - queue, namespace entry writes, config record, the other modules
   * - ``bft_cfg_ctl``
     - operation state machine: checks, commit, durability, release,
       checkpoint and replay requests, snapshot loads
   * - ``bft_cfg_epoch``
     - epoch, bank select and the bank copy after a flip, GC tuning, active
       size total, the pulses after a commit
   * - ``bft_cfg_walk``
     - extent table walks (list moves, compaction, copy back, release) and
       the sharing of the extent read port
   * - ``bft_cfg_cap``
     - capacity limit and write-protect floor
   * - ``bft_cfg_extents``
     - free-extent bitmap, find of the lowest free group, extent takes
   * - ``bft_cfg_cpl``
     - completion slot and the second completion of a checkpoint
   * - ``bft_cfg_tables``
     - namespace table, extent RAMs, translation pipeline
   * - ``bft_cfg_clean``
     - clean marks of the extents and the map page fills
   * - ``bft_cfg_snap``
     - the config snapshot port
   * - ``bft_cfg_unmap``
     - the unmap sequencer

Tables
------

The namespace table has 32 entries per bank, in flops: active, size in LBAs,
base index into the packed extent table, extent count, and the unmapping end.
A namespace whose unmapping end is not zero is unmapping LBAs [size, end) of
its own extent list, so its count still includes the extents of the removed
range. The extent table holds 2,048 entries of 11 bits per bank. A translation
needs the extents of its first and its last LBA in the same cycle, so each bank
is kept as two identical copies in ``bft_ram_1r1w`` wrappers, one read for
each end of the range. A third copy of each bank serves the control side, the
unmap sequencer and the snapshot port, in that order of priority, so none of
them takes a read port from a translation, which has no backpressure. That
makes six RAMs of 2,048 x 11 bits, and the three copies of a bank are always
written together. An extent write reaches the RAMs one cycle after the control
side issues it, from one register per bank, because the write data of a bank
fans out to 48 macros. A translation registers its four read indexes (base of
the namespace in each bank plus the extent number of each end) in the cycle of
the request and reads the RAMs in the next, so the request inputs, the
namespace select and the add never reach the macro address pins in the same
cycle. Nothing reads an entry in the cycle after it is
written: translations only read lists that a commit has published, and the
walks never read back an entry they have just written.

Outside a compaction (below), extent entries are only ever written where no
namespace of either bank points, so they are written into both banks at once
and the two banks differ only in their namespace tables. The namespace entry of an operation is written into
the inactive bank alone. After a flip the whole namespace table of the active
bank is copied over the inactive one in one cycle, two cycles after the flip
(see below), and the next operation waits for that copy before it builds.

The extent table is packed from entry 0 up to the used count:

* NS_CREATE writes its extents from the used count up.
* A grow that needs new extents appends them in place when the namespace's
  list ends at the used count. Otherwise the list is first copied to the used
  count, one entry a cycle, the new extents follow it, and the old entries are
  left as a hole.
* A release shortens the list to the extents the namespace keeps (none after a
  delete) and lowers the used count when the list ended there.

A create or a grow that finds fewer entries above the used count than it
needs packs the table again first. Every list but that of the operation's
namespace is copied, in namespace order and one entry a cycle, from the active
bank into the inactive bank from entry 0 up, and the namespace entries of the
inactive bank get their new bases. The operation's own list follows, then its
new extents. Every extent in use sits in exactly one list, so the packed
table always has room for as many new extents as are free. The flip then
makes the packed table active, and after the bank copy the unit copies the
used entries back into the bank that is now inactive, so that both banks hold
the same entries again before the operation completes. A compaction costs
about 2,048 cycles before the commit and as many after it, and no translation
waits for it. The unmap sequencer reads the base of its namespace afresh for
every piece, because a compaction can move the list under it, while the
position within the list never changes. The sum of base and position goes
into a register every cycle, and that register drives the read address, so
the namespace select and the add never share a cycle with the 32 macro
address pins of the third copies. The sequencer asks for the read only when
the register was loaded after the last namespace entry write, bank copy or
flip, which costs one cycle per piece and never reads a stale base.

Extents are taken from a 2,048-bit free-extent bitmap, lowest free first, so
replaying the same config records over the same snapshot picks the same
extents. A pipelined find-first (``bft_ffs``, two cycles) locates the lowest
64-bit group with a free extent, and the extents of that group are then taken
one a cycle with a 64-bit priority encoder, each cycle writing one extent
entry. Without fills, a namespace of n extents therefore takes about
n + 3 * ceil(n / 64) cycles to build, at most about 2,150 cycles, and a grow
that moves its list adds one cycle per entry moved. Fills come on top of that
(see `Clean map pages`_).

Translation
-----------

.. list-table::
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``xlat_valid``
     - in
     - a request in this cycle, one a cycle, no backpressure
   * - ``xlat_bank``
     - in
     - bank the command was accepted with (``cfg_bank`` at its acceptance)
   * - ``xlat_ns``, ``xlat_lba_first``, ``xlat_lba_last``
     - in
     - namespace and the first and last LBA of the command
   * - ``xlat_old_wait``
     - in
     - level: a command accepted before the last flip is held and not yet
       translated, so the old bank must be kept
   * - ``xlat_rsp_valid``
     - out
     - the answer, exactly two cycles after the request
   * - ``xlat_rsp_status``
     - out
     - OK, NS_INACTIVE or LBA_RANGE
   * - ``xlat_rsp_gmi_first``, ``xlat_rsp_gmi_last``
     - out
     - ``extent[lba >> 20] * 2^20 + lba[19:0]`` of each end, valid with OK.
       The extent bits come from the RAM outputs through the bank select,
       about 300 ps after the clock edge, and the low bits from registers

The status is NS_INACTIVE when the namespace is not active in the requested
bank, else LBA_RANGE when ``lba_last >= size`` or ``lba_last < lba_first``,
else OK. For example, namespace 5 created with 0x40000000 LBAs as the first
namespace owns extents 0 to 1,023, and LBA 0x3F004 translates to GMI 0x3F004.

A request for the bank that has just become inactive is answered from the old
configuration until the bank copy after the flip. The flip's record is
accepted in cycle F, and the copy runs at the end of F+2, or at the end of the
first later cycle in which ``xlat_old_wait`` is low. So old-bank requests may
arrive in F+1 and F+2, and after that only while ``xlat_old_wait`` has stayed
high since F+2. ``bft_cmd_in`` translates a command two cycles after
accepting it unless its decode stage stalls, and a stalled command of the old
bank needs ``xlat_old_wait`` high until it moves on. The next operation builds
only after the copy, so a long wait delays the next commit but no
translation. ``bft_cmd_in`` holds it high while a command accepted with the
old bank sits in its decode stage or in its translation request. This is how commands carry their epoch: a WRITE accepted before a shrink of its
namespace is checked against the old size and completes normally, even into
the removed range, while one accepted after the flip fails with LBA_RANGE.

Operations
----------

.. list-table::
   :header-rows: 1

   * - op
     - checks, in order
     - effect
     - completion info
   * - NS_CREATE
     - I/O enabled (else BAD_STATE); namespace not being deleted (else BUSY);
       namespace inactive and size above 0 (else BAD_ARG); active sizes plus
       the new size at most ``reg_user_capacity`` and at most the capacity
       limit, and enough free extents (else NO_CAPACITY)
     - takes ceil(size / 2^20) extents, has their needed map pages filled,
       commits
     - new epoch
   * - NS_RESIZE
     - I/O enabled (else BAD_STATE); namespace not being deleted (else BUSY);
       namespace active and size above 0 (else BAD_ARG); for a grow, active
       sizes with the new size at most ``reg_user_capacity`` and at most the
       capacity limit, and enough free extents (else NO_CAPACITY)
     - a grow fills the pages of its old last extent up to the new size, takes
       and fills new extents as a create does, and commits; a shrink commits at
       once and flags [new size, old size) unmapping
     - new epoch
   * - NS_DELETE
     - I/O enabled (else BAD_STATE); namespace not being deleted (else BUSY);
       namespace active (else BAD_ARG)
     - commits at once with the namespace inactive and [0, size) unmapping
     - new epoch
   * - GC_TUNE
     - I/O enabled (else BAD_STATE); low below high, reserve below low and
       policy 0 or 1 (else BAD_ARG); ``reg_user_capacity`` at most the
       capacity limit with the new levels (else NO_CAPACITY)
     - commits; ``gc_low``, ``gc_high``, ``gc_reserve`` and ``gc_policy``
       change in the cycle after the flip
     - new epoch
   * - STREAM_MAP
     - I/O enabled (else BAD_STATE); stream below 16 and slot below 4 (else
       BAD_ARG)
     - commits; the unit's copy of the stream map changes, and ``smap_wr``
       pulses in the cycle after the flip
     - new epoch
   * - CHECKPOINT
     - I/O enabled (else BAD_STATE)
     - ``ckpt_req``, then waits for ``ckpt_start``
     - start count
   * - REPLAY
     - I/O disabled (else BAD_STATE)
     - ``rpl_req``, then takes snapshot loads and replayed records until
       ``rpl_done``; OK sets ``cfg_io_enable``
     - 0
   * - DIE_RETIRE
     - I/O enabled (else BAD_STATE), then the check of ``bft_wl``
       (``ret_chk``), then BUSY while the previous DIE_RETIRE has not posted
       its completion, then ``reg_user_capacity`` at most the capacity limit
       with the die retired (else NO_CAPACITY)
     - commits, pulses ``ret_commit`` and ``dret`` in the cycle after the
       flip, and leaves the unit once the record is durable; the completion
       is posted from its own slot when ``drain_done`` has also come
     - new epoch
   * - any other code, including 9
     - none
     - BAD_OP
     - 0

An NS_RESIZE or NS_DELETE of an active namespace whose earlier shrink is still
unmapping waits at the head of the queue until that range is released, and is
then checked and applied as usual. So several operations on one namespace
apply in queue order, and the operations behind them wait too. A grow can
therefore never reach into a range whose old entries are still being
unmapped: when it commits, every entry of the removed range is UNMAPPED in the
map cache and its unmap records are durable, and the pages of the extent above
its clean mark are filled before the commit. A resize or a delete of a
namespace that is being deleted does not wait, because the namespace is gone,
and completes BUSY, as does a create of that namespace id.

Every operation decoded after ``mapc_fatal`` completes with FATAL. A commit
already waiting for its record to become durable also completes with FATAL,
with the new epoch as information, because the journal can no longer make it
durable. Operations that change the configuration and CHECKPOINT are refused
before REPLAY has enabled I/O, because the journal is not running then.

The GC tuning values reset to low 8, high 12, reserve 3 and greedy, which suit
the small geometry of 128 superblocks.

Capacity limit
--------------

The capacity rule of the interface specification is computed by
``bft_cfg_cap`` in passes of 36 cycles, one add per cycle and no divide. A
pass latches its inputs, counts the retired dies below ``reg_geom_dies``
eight a cycle, forms the blocks of a superblock in service with two shifts
and an add (planes are 1 to 4), multiplies that and the pool's bad-block
count by the page count one page bit a cycle, derives D, g and the data
superblocks P, and finally multiplies P by D - g and by D - floor(g / 4), one
bit of P a cycle. The bad units (bad blocks x pages x 4) are subtracted from
both products, and a negative result or a P at or below 0 gives 0.

Passes run back to back on the committed GC tuning and the current inputs,
and their results drive ``cap_limit``, ``cap_floor`` and, a cycle later, the
three status bits: USER_OVER, SPARE_LOW and WRITE_PROTECT (the active size
total above the limit or the floor). USER_OVER follows the rule of the
interface specification. A firmware change is reset, a new value of
``reg_user_capacity``, ``reg_mj_reclaim`` or a geometry register, which we
see against a copy of those inputs from the previous cycle, or new high or
reserve levels in the cycle after a GC_TUNE from the queue commits
(``tune_write``, which a replayed record never raises). The first committed
pass that starts after a firmware change writes USER_OVER as
``reg_user_capacity`` above the limit. Every other committed pass only clears
it, when the limit is at least ``reg_user_capacity``. A pass during which a
firmware change arrives writes nothing, and the next one decides.

While REPLAY runs (from the request's handshake to its completion), the passes
take the bad-block count, the retired superblock count and the retired-die
mask from registers that stopped following the inputs when REPLAY started.
REPLAY restores the GC tuning from the config snapshot before the bad maps,
but the table's recount publishes the bad blocks at its own pace, and the
retired-die mask is loaded a few cycles after the tuning. With the losses held
back, the restored tuning is always judged before them, so a USER_OVER that
only the reset levels caused is cleared before any restored loss can lower
the limit.
``cfg_host_enable`` is ``cfg_io_enable`` while a pass has completed
and USER_OVER is clear, and ``bft_cmd_in`` takes host commands on it, while
every other unit keeps using ``cfg_io_enable``. ``cfg_write_protect`` makes
``bft_cmd_in`` refuse WRITEs and TRIMs.

An operation that needs the check (a create, a grow, a GC_TUNE, a
DIE_RETIRE) moves to state CAP after its other checks and pulses a request
with the levels it would commit (GC_TUNE) or the die it would retire. The
request is served by the next pass that starts after it, so the answer uses
the inputs of that moment, and it arrives at most about 80 cycles later in
CAP_WAIT. A create or a grow then compares its new total with both
``reg_user_capacity`` and the limit in CHECK, and a GC_TUNE or DIE_RETIRE
completes NO_CAPACITY when ``reg_user_capacity`` is above it. Replayed
records skip the check, because they were checked when they first
committed.

The pool counts come in from ``bft_sbt`` on ``pool_bad_blocks`` (bad blocks
of the pool superblocks on dies in service) and ``pool_retired`` (superblocks
in state RETIRED). Outside REPLAY a pass takes whatever values they hold when
it starts, so a grown bad block reaches CAP_LIMIT once the table has recounted
its bad maps and the next pass has run.

.. list-table:: capacity ports
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``reg_geom_dies``, ``reg_geom_planes``, ``reg_geom_blocks``,
       ``reg_geom_pages``, ``reg_mj_reclaim``
     - in
     - the registers of the same names
   * - ``pool_bad_blocks``, ``pool_retired``
     - in
     - pool counts of the superblock table
   * - ``cap_limit``, ``cap_floor``, ``cap_active``
     - out
     - CAP_LIMIT, CAP_FLOOR and ACTIVE_UNITS
   * - ``cap_status``
     - out
     - VALID, WRITE_PROTECT, SPARE_LOW and USER_OVER in bits 3 to 0
   * - ``cfg_host_enable``, ``cfg_write_protect``
     - out
     - acceptance of host commands, and the refusal of WRITE and TRIM

Commit
------

The record is offered on ``cfgrec`` and held until accepted. In the cycle of
the handshake the epoch advances by one (wrapping at 256) and ``cfg_bank``
flips, both registered, so they change for the next cycle. In the cycle after
the handshake the unit samples ``jrnl_append_count``, which by then counts the
record, and completes the operation once ``jrnl_durable_count - target`` is
non-negative as a 32-bit signed number. The bank copy runs at the end of the
second cycle after the handshake, and the next operation can build from then
on. ``cfg_events`` pulses COMMIT (bit 0) in the cycle after every flip of a
commit (not of a replayed record).

.. list-table:: config record (``BFT_RT_CONFIG``)
   :header-rows: 1

   * - bits
     - field
   * - 63
     - 0
   * - 62:58
     - record type 6
   * - 57:54
     - operation, low four bits (9 for a release)
   * - 53:46
     - the new epoch (the current epoch for a release)
   * - 45:41
     - namespace
   * - 40:31
     - sequence number, low ten bits (0 for a release)
   * - 30:0
     - NS_CREATE and NS_RESIZE: new size in LBAs. NS_DELETE: 0. GC_TUNE: low
       in 7:0, high in 15:8, reserve in 23:16, policy in 24. STREAM_MAP:
       stream in 5:2, slot in 1:0. DIE_RETIRE: the die in 5:0. Release: the
       size the namespace keeps (0 after a delete)

The record carries no extent numbers, because replay repeats the
lowest-free-first choice. An NS_RESIZE record with a size below the size the
namespace has when the record is applied, and every NS_DELETE record, mark the
removed range unmapping. The range is not written into the record because
replay knows the old size from its own tables.

CHECKPOINT completes when ``jrnl_durable_count`` reaches the start count
reported on ``ckpt_start`` (a pulse, which may come in the cycle of the request
handshake). Its root is reported later on ``ckpt_root_valid`` and posted as a
second completion with ``BFT_CFGC_SECOND`` set, the sequence number of the
CHECKPOINT and the root information. Only one root can be outstanding, so a
second CHECKPOINT waits before its request until the first one's root has been
posted. A pending second completion goes to ``cfgc`` ahead of the current
operation's completion.

DIE_RETIRE
----------

The checks of a DIE_RETIRE need the retired-die mask and a capacity product
that ``bft_wl`` keeps, so after the I/O check we pulse ``ret_chk_valid`` with
argument 0 in ``ret_chk_die`` and wait for ``ret_chk_done`` (at most 29 cycles
later). A status other than OK completes the operation with that status. An OK
commits like a GC_TUNE: the record carries the die, and in the cycle after the
flip ``ret_commit`` sets the die in the mask of ``bft_wl`` and ``dret_valid``
starts its drain, both with ``dret_die``. A replayed DIE_RETIRE record skips
the check and pulses ``ret_commit`` alone, because the drain of a replayed
retire is restarted by ``bft_wl`` when REPLAY completes.

The drain runs for a long time, so the operation does not hold the queue for
it. Once the record is durable the unit goes back to idle without a
completion and the retire slot of ``bft_cfg_cpl`` takes over. It posts the
completion (OK, the new epoch as information, second flag clear) when it has
seen both the durable record and ``drain_done``, ahead of the current
operation's completion but after a pending checkpoint root. While the slot is
busy a further DIE_RETIRE that passes the check of ``bft_wl`` completes BUSY,
so there is one retire completion at a time. A fatal error while the record is
not yet durable completes the retire with FATAL and clears the slot.

.. list-table:: DIE_RETIRE ports
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``ret_chk_valid``, ``ret_chk_die``
     - out
     - check request, one cycle, and the die as given in argument 0
   * - ``ret_chk_done``, ``ret_chk_status``
     - in
     - the answer, one cycle
   * - ``ret_commit``, ``dret_valid``, ``dret_die``
     - out
     - pulses in the cycle after the flip (``dret_valid`` not for a replayed
       record) and the die
   * - ``ret_load_valid``, ``ret_load_mask``
     - out
     - pulse in the cycle after a snapshot load of address 2,113, and the
       mask it loads
   * - ``retired_mask``
     - in
     - the current mask, answered at snapshot address 2,113
   * - ``drain_done``
     - in
     - the drain has finished

Unmap and release
-----------------

``bft_cfg_unmap`` watches the unmapping flags of the active bank. When it is
idle and I/O is enabled, it takes the lowest flagged namespace, reads its
size, base and end, and walks [size, end) one extent at a time: it reads the
extent table entry of the current LBA, and offers one piece on ``nsq`` that
runs to the end of that extent or of the range, whichever comes first. The
first piece of a namespace carries ``nsq_fence``. It counts the pieces handed
over against the ``nsdone`` pulses, and once every piece is done it asks the
control side for a release.

For example, a shrink of namespace 2 from 0x250000 to 0x100010 LBAs, whose
list holds extents 10, 11 and 12, unmaps LBAs 0x100010 to 0x24FFFF in two
pieces: GMI 0xB00010 for 0xFFFF0 units (the rest of extent 11) and GMI
0xC00000 for 0x50000 units (extent 12). Extent 11 stays with the namespace,
and extent 12 goes back to the free bitmap at the release.

.. list-table:: unmap port (to ``bft_trim``)
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``nsq_valid``, ``nsq_ready``
     - out, in
     - one piece, held with its fields until ready
   * - ``nsq_gmi``
     - out
     - first GMI of the piece
   * - ``nsq_count``
     - out
     - units, 1 to 2^20 (21 bits); a piece never crosses an extent
   * - ``nsq_fence``
     - out
     - set on the first piece of a namespace: ``bft_trim`` issues nothing of
       it before every command accepted on s_cmd earlier has completed
   * - ``nsdone_valid``
     - in
     - pulse, the oldest piece not yet done is unmapped and its decrements
       and drops are handed over

The release runs between operations, ahead of the queue. The unit offers a
release record (operation 9), which does not flip the bank or the epoch,
samples the append count in the next cycle and waits until the record is
durable. Every unmap record of the range was appended before it, because
``nsdone`` comes only after the journal took the last row of the range, so
the whole range is durable too. Then it reads the extent entries past the
ones the namespace keeps, one a cycle, and sets each extent's bit in the free
bitmap. Finally it writes the namespace entry into both banks with the kept
count and no unmapping end (all zero after a delete), lowers the used count
if the list ended it, tells the sequencer, and pulses UNMAP_DONE (bit 1 of
``cfg_events``). Until then the extents stay out of the free bitmap, so a
reused extent is always clean after a power cut, and a namespace id being
deleted cannot be created again.

Replay repeats the release at the same point of the record sequence, so the
free bitmap that a later create or grow finds is the same in both.

Replay ports
------------

During REPLAY the replay engine in ``bft_jrnl`` rebuilds the tables through two
ports, which the unit serves while the REPLAY operation waits for
``rpl_done``. A ``rpl_done`` pulse that arrives while a load or a replayed
record is still being applied is kept, and the REPLAY completes after it.
REPLAY clears the free bitmap, the used count, the active sizes and every
namespace entry when ``bft_jrnl`` accepts the request.

.. list-table:: snapshot load and record replay (from ``bft_jrnl``)
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``cld_valid``, ``cld_ready``
     - in, out
     - one snapshot entry to load, held until ready
   * - ``cld_addr``
     - in
     - 0 to 31 namespace entry, 32 + *i* extent entry *i* with the clean mark
       of extent *i*, 2,080 + *n* unmapping end of namespace *n*, 2,112 GC
       tuning, 2,113 retired-die mask, 2,114 stream map, in the layout of
       the snapshot port
       below
   * - ``cld_data``
     - in
     - the 64-bit entry
   * - ``cld_epoch``
     - in
     - the epoch of the snapshot, which every load sets
   * - ``cld_done``
     - out
     - pulse three cycles after the handshake, once the entry is in both banks
   * - ``crep_valid``, ``crep_ready``
     - in, out
     - one CONFIG record of the journal walk, held until ready
   * - ``crep_data``
     - in
     - the 64-bit record

``cld_ready`` and ``crep_ready`` come from registered state only. Loads and
replayed records take turns: a ``cld_valid`` gives the turn to loads from the
next cycle, and a ``crep_valid`` without one gives it back. ``cld_ready`` is
high in the loads' turn while the unit is at rest (idle, or waiting for a
``rpl_done`` that has not yet been seen), no release is waiting and no
``cld_done`` is being sent. ``crep_ready`` is high in the records' turn while
the unit is at rest and no release is waiting, so the two are never taken in
one cycle. The first load of a run and the first record after loads
therefore wait one cycle. A ``rpl_done`` that arrives in the cycle a load or
a record is taken is kept like one that arrives while it is applied. ``cld_ready`` is also low while the clean marks are being swept (2,048
cycles from the REPLAY request) and for two cycles after a replayed flip. A namespace entry
load writes the entry into both banks, adds an active size to the total and
raises the used count to the end of its list. An unmapping end load writes the
end of namespace *n* into both banks and flags the namespace if the end is not
zero. An extent entry load writes the entry into both banks and the mark into
the mark RAM, and takes the extent out of the free bitmap when entry *i* lies
inside the list of a loaded namespace. The namespace entries must therefore
be loaded before the extent entries. Entries outside every list are loaded but
own nothing.

A replayed record is applied as its commit applied it: the same checks (the
I/O check excepted), the same lowest-free-first extents, the same fills on
``xfill`` and the same table writes. The bank flips, and the epoch takes the
record's epoch, without a record or a completion. A shrink or a delete flags
its range unmapping, and a release record (operation 9) frees the extents at
once, since the record was durable. A STREAM_MAP record pulses ``smap_wr`` as
its commit did. ``crep_ready`` is high only while the unit is at rest, so the
next record waits until the previous one is fully applied.

The unit keeps a copy of the committed stream map for the snapshot. A load of
address 2,114 replaces the copy and hands it to ``bft_alloc`` as 16 writes on
``smap_wr``, streams 0 to 15, one a cycle from the second cycle after the
handshake. A STREAM_MAP pulse takes the port first and delays the next write
by a cycle. Each write carries the copy's current value of its stream, so
``bft_alloc`` ends with the copy in either order, and a replayed record that
follows the load closely is never undone by the restore.

After REPLAY completes and enables I/O, the sequencer finds every namespace
still flagged unmapping, from the snapshot or from a replayed shrink or
delete, and restarts its unmap from the start of the range.

Clean map pages
---------------

A format writes nothing to the DDR map region. Filling the whole user
capacity with UNMAPPED at format time would cost one DDR beat per eight
entries of map space that may never be used, and it would not cover every
case either: namespaces take whole 1 Mi-unit extents lowest free first, so a
second namespace can land in an extent beyond the capacity that a format
would have filled. Instead, each namespace has its own map pages filled when
it is created or grows.

For each extent we keep a clean mark, the number of its 4 KiB map pages
(1,024 entries each), counted from page 0, that are known to hold UNMAPPED
since the format. A mark runs from 0 to 1,024 and every mark is 0 after a
format. Map page *p* of extent *e* holds the entries of GMIs
``e * 2^20 + p * 1024`` to ``+ 1023``, at DDR byte address
``(L2P_BASE << 12) + 4 * GMI``. Entries that a namespace wrote below its mark
are unmapped again before the extent is released or the range regrows, so the
mark stays true for every entry that no namespace covers.

NS_CREATE needs, in each extent it takes, the pages that cover the
namespace's LBAs there: 1,024 in every extent but the last, and
ceil(remaining units / 1,024) in the last, where the remaining units are
``size - (n - 1) * 2^20`` for n extents. A grow needs the same of its new
extents, and in its old last extent either all 1,024 pages (when new extents
follow it) or the pages of the new size. Where the mark is lower than that, we
ask ``bft_jrnl`` on ``xfill`` to fill pages [mark, needed) of the extent with
UNMAPPED, and when ``xfill_done`` comes back we raise the mark to the needed
count. The namespace entry is built and the config record offered only after
every fill of the operation is done, so the commit itself keeps its budget.
For example, a first namespace of 0x14_0001 units takes extents 0 and 1, and
the unit fills pages 0 to 1,023 of extent 0 and then pages 0 to 256 of
extent 1 (0x40001 units need 257 pages). A later namespace that takes extent 1
again after a delete would find a mark of 257 and only fill what lies above
it.

The fill is preparation time, in proportion to the new map space: one DDR
beat per eight entries, so a whole extent is 131,072 beats, about 149,000
cycles at full DDR speed beside a full-rate journal. It delays the operation's
completion but no host command, and other config operations wait in the queue
as they do behind any operation.

The marks sit in a ``bft_ram_1r1w`` of 2,048 x 11 bits in ``bft_cfg_clean``.
The extents an operation needs go through a four-entry queue at one a cycle.
The unit reads each extent's mark as it leaves the queue, compares it with the
needed count in the next cycle, and either passes on to the next extent or
holds while one fill is outstanding. An operation whose extents are all clean
therefore costs no more cycles than before. REPLAY clears the marks with a
sweep of 2,048 cycles that starts when ``bft_jrnl`` accepts the request, and
snapshot loads then write the restored marks. Mark reads wait for the sweep,
and before the first sweep after reset every mark reads as 0.

.. list-table:: fill port (to ``bft_jrnl``)
   :header-rows: 1

   * - signal
     - direction
     - meaning
   * - ``xfill_valid``, ``xfill_ready``
     - out, in
     - a fill request, held with its fields until ready
   * - ``xfill_extent``
     - out
     - extent number (11 bits)
   * - ``xfill_first``, ``xfill_end``
     - out
     - map pages [first, end) of the extent, first below end, end at most
       1,024 (11 bits each)
   * - ``xfill_done``
     - in
     - pulse once every write of the fill has its response

Only one fill is outstanding at a time: a new request comes only after the
previous one's ``xfill_done``.

Config snapshot port
--------------------

``bft_jrnl`` reads the config snapshot of a checkpoint round one 64-bit entry
at a time. The requester holds ``csnap_valid`` with a stable ``csnap_addr``
until ``csnap_done`` pulses for one cycle with ``csnap_data``, drops valid in
the next cycle and keeps it low for at least one cycle. Each valid period is
answered exactly once.

.. list-table:: snapshot answers, from the active bank
   :header-rows: 1

   * - ``csnap_addr``
     - ``csnap_data``
   * - 0 to 31, namespace *n*
     - bit 63 active, bit 62 unmapping, 55:44 number of extents (with those of
       an unmapping range), 42:32 index of the first extent table entry, 31:0
       size in LBAs, other bits zero; all zero for an unused namespace
   * - 32 + *i*, *i* below 2,048
     - 10:0 extent table entry *i*, 42:32 clean mark of extent *i*, other
       bits zero
   * - 2,080 + *n*, namespace *n*
     - 31:0 unmapping end of namespace *n* (0 when nothing is unmapping),
       other bits zero
   * - 2,112
     - GC tuning: 7:0 low, 15:8 high, 23:16 reserve, 24 policy, other bits
       zero
   * - 2,113
     - retired-die mask, bit *d* for die *d*
   * - 2,114
     - stream map, bits ``2s + 1:2s`` the host open superblock of stream *s*
   * - any other address
     - zero

A namespace, unmapping end, GC tuning, retired-mask or stream-map entry is
answered from flops in the
cycle after the request. An extent entry reads the snapshot copy of the extent
RAM and the mark RAM together, once the extent read port is free of the
control side and the sequencer and the mark RAM is free of the fill queue and
of the sweep, so it is answered two cycles after that. Note that the mark in
the answer for address 32 + *i* belongs to extent *i*, not to the extent that
table entry *i* names, which lets the snapshot carry all 2,048 marks in the
same walk. Entries outside every namespace's list are not cleared and read as
whatever they last held.

Reset
-----

Reset clears the queue, the tables' control state and every namespace entry,
the epoch (0), the bank (0), ``cfg_io_enable``, the GC tuning (to its reset
values), the stream map (stream *s* on host open superblock *s* mod 4, which
is also the reset map of ``bft_alloc``), the free-extent bitmap (all free), the
sequencer and the mark state,
so marks read as 0 until the sweep of the next REPLAY. ``s_cfg_ready`` is low
while ``rst_n`` is low and in the first cycle after it, and a descriptor
offered in that cycle is taken in the next. ``cld_ready`` and ``crep_ready``
are low in reset. Translations are answered from the first cycle after reset,
with NS_INACTIVE for every namespace. The extent RAMs are not cleared, because
only entries of namespace lists are ever read. A reset in the middle of an
unmap drops it, and the REPLAY after the reset restarts it from the journal.

Verification
------------

``make unit-cfg`` runs ``dv/unit/cfg/tb_cfg.cpp`` with assertions on and from
random initial state. Its model processes every operation when the unit takes
it from its queue (the testbench watches the queue pop, so that the model and
the unit agree on which releases came before it), keeps every committed
configuration with its packed table, and checks every completion, every
record, the epoch, bank and GC tuning outputs in every cycle, every ``smap_wr``
pulse and restore write, and a random translation in most cycles against the configuration of
the requested bank (old-bank requests in the two cycles after each flip). A
completion that needs durability must come after the durable count reached
its target.

A model of ``bft_trim`` takes ``nsq`` pieces with random backpressure and
answers them in order after a random latency. It checks that the first piece
of each namespace carries the fence and matches the start of a range that the
active configuration flags unmapping, that the later pieces follow that
range's extents in order, that the release record names the namespace with
its kept size, and that UNMAP_DONE comes only once that record is durable.
The model applies the release there.

A model of ``bft_jrnl``'s fill takes ``xfill`` requests with random
backpressure and answers each after a random latency (up to 64 cycles, and
sometimes thousands). It keeps its own clean marks, raised at each
``xfill_done`` and cleared at each REPLAY, and checks that every request
belongs to an extent the operation in progress needs, starts at the model's
mark and ends at the page count the model computes from the size, so no page
is filled twice. At each config record of a create or grow it checks that
every extent needed is clean up to its count and that no fill is outstanding.
A snapshot requester sends random addresses in every test and checks
namespace entries, unmapping ends, GC tuning and the stream map against the active
configuration (or the one before a flip or a release in flight), extent
entries of every namespace list, and every mark against the model (a mark
raised in the last four cycles may still read as before).

``bft_cfg_check`` adds the fill handshake, one fill at a time, a done only for
an outstanding fill, a create or grow commit only with every fill done, the
snapshot rules (request held until its answer, dropped after, one one-cycle
answer per valid period), flips only with a record outside replay, the free
count equal to the bits set in the free bitmap, the ``nsq`` and ``cld``
handshakes, one ``cld_done`` per load, a release only of a flagged namespace,
and committed GC tuning that always satisfies its checks.

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - first_cycle_after_reset
     - REPLAY offered in the first cycle after reset, then NS_CREATE
   * - replay_gating
     - operations before REPLAY, a failed REPLAY, a second REPLAY
   * - create_capacity_small, create_capacity_default
     - 120 random operations (creates to exhaustion, zero sizes, active
       namespaces, bad stream maps, random resizes, deletes, GC_TUNE and
       DIE_RETIRE, unknown codes) with the journal counts starting near
       wrap-around, then translations with commits
   * - extent_exhaust
     - sizes of 65 extents plus one unit until the extents run out
   * - stream_map
     - valid and invalid stream maps
   * - flip_backpressure
     - strong backpressure on ``cfgrec`` and ``cfgc``, every cycle translated,
       old bank requested whenever allowed
   * - checkpoint
     - checkpoints with and without the start in the handshake cycle, second
       completions
   * - fatal
     - a commit waiting for durability and later operations after
       ``mapc_fatal``
   * - reset_mid_traffic
     - six resets at random points of busy traffic with creates, resizes,
       deletes and unmaps in flight, then REPLAY and NS_CREATE from the first
       cycle after reset
   * - clean_marks
     - fourteen creates whose last extents need 1, 2, 5, 257, 1,023 or 1,024
       pages, with 10% fill readiness and fill latencies up to 4,600 cycles;
       the pages filled must add up to exactly the pages needed
   * - snapshot_port
     - back-to-back snapshot requests from reset on (marks read 0 before the
       first REPLAY, requests wait for the sweep), while creates fill and
       commit and every cycle carries a translation
   * - resize_random
     - six namespaces, then 80 random shrinks, grows, deletes and creates,
       every cycle translated on both banks around each commit, with
       ``xlat_old_wait`` held for up to 40 cycles after half of the flips
   * - grow_after_shrink
     - a shrink inside an extent with the unmap held, a grow queued behind it
       that must not commit before the release, and later grows whose fills
       must add up to exactly the pages above the marks; a create of a
       deleting namespace is BUSY
   * - delete
     - two deletes with the unmaps held, a create, a resize and a delete of a
       deleting namespace (BUSY), a grow that moves its list, unknown
       namespaces (BAD_ARG), then creates that reuse the released extents
   * - errors
     - NS_RESIZE, NS_DELETE and GC_TUNE before REPLAY, past the capacity,
       zero size, unknown and existing namespaces, every GC_TUNE argument
       error, code 9, DIE_RETIRE, a grow past the free extents
   * - gc_tune
     - 60 random GC_TUNE operations, half of them valid, with rare record
       readiness
   * - back_to_back
     - 62 commits with every ready high, the queue always full and releases
       racing the operations; COMMIT events counted
   * - queue_backpressure
     - twelve operations with the completion path blocked: ``s_cfg_ready``
       goes low, and every operation completes once it opens
   * - compaction
     - holes left by a delete and a moved list, a create and a grow that pack
       the table again while a shrink's unmap is in flight, every cycle
       translated on both banks
   * - replay_ports
     - loads of a snapshot with an active, a deleting and a shrunk namespace,
       GC tuning and marks, replayed create, grow, shrink, release, GC_TUNE
       and STREAM_MAP records, then the restarted unmaps and new operations
       on the rebuilt free bitmap
   * - capacity_rule
     - on the small geometry: a create at the limit and one unit past it,
       GC_TUNE and DIE_RETIRE refused by the limit with their levels or die,
       a grow at the limit of the tightest levels and one unit past it, then
       bad blocks and retired superblocks driven on the pool inputs; the
       limit, floor, active total, status bits, host enable and
       write-protect are checked against the model after each step
   * - capacity_decide
     - on the small geometry at the limit: a pool fall gives SPARE_LOW and a
       rise ends it, a USER_CAPACITY written above the fallen limit sets
       USER_OVER and a pool rise clears it, a later fall leaves it clear,
       write-protect below the floor stays through a partial rise and ends
       with a full one, MJ_RECLAIM raised sets USER_OVER, and a GC_TUNE that
       lowers the limit under the active units gives SPARE_LOW alone
   * - capacity_replay
     - USER_CAPACITY at the limit of GC_TUNE 6, 8, 4 written before REPLAY
       (USER_OVER against the reset levels), a snapshot with a namespace of
       that size and those levels (USER_OVER clears), 200 bad blocks and a
       replayed GC_TUNE during REPLAY (held back, then SPARE_LOW and
       WRITE_PROTECT with host I/O on after REPLAY), then USER_CAPACITY
       written at and above the new limit
   * - capacity_figures
     - the limits of the default and the small geometry at the reset and the
       tightest GC_TUNE levels, checked against the model and printed
   * - die_retire
     - DIE_RETIRE before REPLAY and with every check status of a responder
       in the role of ``bft_wl``, a retire whose drain is held while a second
       retire (BUSY), the same die again (BAD_STATE), a GC_TUNE and a create
       commit behind it, a retire with a slow journal, then the mask loaded
       from a snapshot and a replayed DIE_RETIRE record that starts no drain.
       The retire completion must follow both the durable record and
       ``drain_done``, and the retired-mask snapshot entry is requested at
       random throughout
   * - smap_restore
     - two STREAM_MAPs, a reset (the snapshot answers the reset map), then a
       REPLAY that loads a stream map and replays a STREAM_MAP record right
       behind it, and a STREAM_MAP after the REPLAY, with the stream map
       requested on the snapshot port throughout

The model computes the capacity limit from the formula of the interface
specification and refuses creates, grows, GC_TUNE and DIE_RETIRE by it, so
every test checks the NO_CAPACITY decisions of the unit. The other tests run
the default geometry, where the limit only binds for high GC levels.

At seed 11 (``make unit-cfg``) all twenty-seven tests pass.
create_capacity_default makes 1,911 fills, clean_marks makes 26 fills of
16,655 pages, snapshot_port answers 10,152 requests beside 52,466 checked
translations with the longest wait 2,042 cycles (the sweep),
resize_random makes 65 commits, 140 unmap pieces, 33 releases and 638
old-bank translations, compaction packs the table twice beside 52,624
checked translations, capacity_rule sees 6 OK and 6 NO_CAPACITY
completions, and capacity_figures reads limits of 2,209,536,000 and
2,225,002,752 units on the default geometry and 198,016 and 211,344 on the
small one.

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
   * - ``bft_cfg.v``
     - 847
     - 95
   * - ``bft_cfg_ctl.v``
     - 853
     - 452
