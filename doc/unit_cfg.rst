Config unit (bft_cfg)
=====================

``bft_cfg`` owns the config queue, the namespace and extent tables and the
epoch commit. It takes one operation at a time from a four-entry queue,
validates it against the committed configuration, builds the change in the
inactive bank of its tables and commits it by offering a config record to the
journal. The bank select and the epoch flip in the cycle that record is
accepted, so every command accepted from the next cycle on translates with the
new configuration. The operation completes once the journal is durable past
the record. The queue keeps accepting descriptors while an operation is being
processed, and ``s_cfg_ready`` is low only when it holds four.

The unit is split into these modules:

.. list-table::
   :header-rows: 1

   * - module
     - contents
   * - ``bft_cfg``
     - queue, control, free-extent bitmap, completions
   * - ``bft_cfg_tables``
     - namespace table, extent RAMs, translation pipeline
   * - ``bft_cfg_clean``
     - clean marks of the extents and the map page fills
   * - ``bft_cfg_snap``
     - the config snapshot port

Tables
------

The namespace table has 32 entries per bank, in flops: active, size in LBAs,
base index into the packed extent table and extent count. The extent table
holds 2,048 entries of 11 bits per bank. A translation needs the extents of
its first and its last LBA in the same cycle, so each bank is kept as two
identical copies in ``bft_ram_1r1w`` wrappers, one read for each end of the
range. A third copy of each bank serves the snapshot port, so a snapshot read
never takes a read port from a translation, which has no backpressure. That
makes six RAMs of 2,048 x 11 bits, and the three copies of a bank are always
written together.

Namespaces are packed in creation order. A new namespace takes the entries from
the used count upwards, which no namespace of either bank references yet, so
its extent entries are written into both banks while translations continue.
Only the namespace entry itself is written into the inactive bank alone. After
a flip the inactive bank lacks the change, and the whole namespace table of the
active bank is copied over it in one cycle, two cycles after the flip (see
below). The next operation waits for that copy before it builds.

Extents are taken from a 2,048-bit free-extent bitmap, lowest free first, so
replaying the same config records over the same snapshot picks the same
extents. A pipelined find-first (``bft_ffs``, two cycles) locates the lowest
64-bit group with a free extent, and the extents of that group are then taken
one a cycle with a 64-bit priority encoder, each cycle writing one extent
entry. Without fills, a namespace of n extents therefore takes about
n + 3 * ceil(n / 64) cycles to build, at most about 2,150 cycles. Fills come on
top of that (see `Clean map pages`_).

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
   * - ``xlat_rsp_valid``
     - out
     - the answer, exactly two cycles after the request
   * - ``xlat_rsp_status``
     - out
     - OK, NS_INACTIVE or LBA_RANGE
   * - ``xlat_rsp_gmi_first``, ``xlat_rsp_gmi_last``
     - out
     - ``extent[lba >> 20] * 2^20 + lba[19:0]`` of each end, valid with OK

The status is NS_INACTIVE when the namespace is not active in the requested
bank, else LBA_RANGE when ``lba_last >= size`` or ``lba_last < lba_first``,
else OK. For example, namespace 5 created with 0x40000000 LBAs as the first
namespace owns extents 0 to 1,023, and LBA 0x3F004 translates to GMI 0x3F004.

A request for the bank that has just become inactive is answered from the old
configuration if it arrives in one of the two cycles after the flip (the
flip's record is accepted in cycle F, and such requests may arrive in F+1 and
F+2). From F+3 on, only the active bank may be requested. ``bft_cmd_in`` meets
this by translating each command at most two cycles after accepting it.

Operations
----------

.. list-table::
   :header-rows: 1

   * - op
     - checks, in order
     - effect
     - completion info
   * - NS_CREATE
     - I/O enabled (else BAD_STATE); namespace inactive and size above 0 (else
       BAD_ARG); active sizes plus the new size at most ``reg_user_capacity``
       and enough free extents (else NO_CAPACITY)
     - takes ceil(size / 2^20) extents, has their needed map pages filled,
       commits
     - new epoch
   * - STREAM_MAP
     - I/O enabled (else BAD_STATE); stream below 16 and slot below 4 (else
       BAD_ARG)
     - commits and pulses ``smap_wr`` in the cycle after the flip
     - new epoch
   * - CHECKPOINT
     - I/O enabled (else BAD_STATE)
     - ``ckpt_req``, then waits for ``ckpt_start``
     - start count
   * - REPLAY
     - I/O disabled (else BAD_STATE)
     - ``rpl_req``, then waits for ``rpl_done``; OK sets ``cfg_io_enable``
     - 0
   * - NS_RESIZE, NS_DELETE, GC_TUNE, DIE_RETIRE
     - none
     - UNSUPPORTED
     - 0
   * - any other code
     - none
     - BAD_OP
     - 0

Every operation decoded after ``mapc_fatal`` completes with FATAL. A commit
already waiting for its record to become durable also completes with FATAL,
with the new epoch as information, because the journal can no longer make it
durable. Operations that change the configuration and CHECKPOINT are refused
before REPLAY has enabled I/O, because the journal is not running then.

Commit
------

The record is offered on ``cfgrec`` and held until accepted. In the cycle of
the handshake the epoch advances by one (wrapping at 256) and ``cfg_bank``
flips, both registered, so they change for the next cycle. In the cycle after
the handshake the unit samples ``jrnl_append_count``, which by then counts the
record, and completes the operation once ``jrnl_durable_count - target`` is
non-negative as a 32-bit signed number. The bank copy runs at the end of the
second cycle after the handshake, and the next operation can build from then
on.

.. list-table:: config record (``BFT_RT_CONFIG``)
   :header-rows: 1

   * - bits
     - field
   * - 63
     - 0
   * - 62:58
     - record type 6
   * - 57:54
     - operation, low four bits
   * - 53:46
     - the new epoch
   * - 45:41
     - namespace
   * - 40:31
     - sequence number, low ten bits
   * - 30:0
     - NS_CREATE: size in LBAs. STREAM_MAP: stream in 5:2, slot in 1:0

The record carries no extent numbers, because replay repeats the
lowest-free-first choice.

CHECKPOINT completes when ``jrnl_durable_count`` reaches the start count
reported on ``ckpt_start`` (a pulse, which may come in the cycle of the request
handshake). Its root is reported later on ``ckpt_root_valid`` and posted as a
second completion with ``BFT_CFGC_SECOND`` set, the sequence number of the
CHECKPOINT and the root information. Only one root can be outstanding, so a
second CHECKPOINT waits before its request until the first one's root has been
posted. A pending second completion goes to ``cfgc`` ahead of the current
operation's completion.

Clean map pages
---------------

A format writes nothing to the DDR map region. Filling the whole user
capacity with UNMAPPED at format time would cost one DDR beat per eight
entries of map space that may never be used, and it would not cover every
case either: namespaces take whole 1 Mi-unit extents lowest free first, so a
second namespace can land in an extent beyond the capacity that a format
would have filled. Instead, each namespace has its own map pages filled when
it is created.

For each extent we keep a clean mark, the number of its 4 KiB map pages
(1,024 entries each), counted from page 0, that are known to hold UNMAPPED
since the format. A mark runs from 0 to 1,024 and every mark is 0 after a
format. Map page *p* of extent *e* holds the entries of GMIs
``e * 2^20 + p * 1024`` to ``+ 1023``, at DDR byte address
``(L2P_BASE << 12) + 4 * GMI``.

NS_CREATE needs, in each extent it takes, the pages that cover the
namespace's LBAs there: 1,024 in every extent but the last, and
ceil(remaining units / 1,024) in the last, where the remaining units are
``size - (n - 1) * 2^20`` for n extents. Where the mark is lower than that, we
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
cycles at full DDR speed beside a full-rate journal. It delays the create's
completion but no host command, and other config operations wait in the queue
as they do behind any operation.

The marks sit in a ``bft_ram_1r1w`` of 2,048 x 11 bits in ``bft_cfg_clean``.
The extents a create takes go through a four-entry queue at one a cycle. The
unit reads each extent's mark as it leaves the queue, compares it with the
needed count in the next cycle, and either passes on to the next extent or
holds while one fill is outstanding. A create whose extents are all clean
therefore costs no more cycles than before. REPLAY clears the marks with a
sweep of 2,048 cycles that starts when ``bft_jrnl`` accepts the request.
Creates and mark reads wait for the sweep, and before the first sweep after
reset every mark reads as 0.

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
     - bit 63 active, 55:44 number of extents, 42:32 index of the first
       extent table entry, 31:0 size in LBAs, other bits zero; all zero for an
       inactive namespace
   * - 32 + *i*, *i* below 2,048
     - 10:0 extent table entry *i*, 42:32 clean mark of extent *i*, other
       bits zero
   * - 2,080 and above
     - zero

A namespace entry is answered from flops in the cycle after the request. An
extent entry reads the snapshot copy of the extent RAM and the mark RAM
together, once the mark RAM is free of the create's queue and of the sweep, so
it is answered two cycles after that. Note that the mark in the answer for
address 32 + *i* belongs to extent *i*, not to the extent that table entry *i*
names, which lets the snapshot carry all 2,048 marks in the same walk. Entries
past the packed namespaces are not cleared and read as whatever they last
held.

Reset
-----

Reset clears the queue, the tables' control state, the epoch (0), the bank (0),
``cfg_io_enable``, the free-extent bitmap (all free) and the mark state, so
marks read as 0 until the sweep of the next REPLAY. ``s_cfg_ready`` is low
while ``rst_n`` is low and in the first cycle after it, and a descriptor
offered in that cycle is taken in the next. Translations are answered from the
first cycle after reset, with NS_INACTIVE for every namespace. The extent RAMs
are not cleared, because only entries of active namespaces are ever read for a
translation.

Verification
------------

``make unit-cfg`` runs ``dv/unit/cfg/tb_cfg.cpp`` with assertions on and from
random initial state. Its model processes the operations in queue order, keeps
every committed configuration, and checks every completion, every record, the
epoch and bank in every cycle, the ``smap_wr`` pulse and a random translation
in most cycles against the configuration of the requested bank (old-bank
requests in the two cycles after each flip). A completion that needs
durability must come after the durable count reached its target.

A model of ``bft_jrnl``'s fill takes ``xfill`` requests with random
backpressure and answers each after a random latency (up to 64 cycles, and
sometimes thousands). It keeps its own clean marks, raised at each
``xfill_done`` and cleared at each REPLAY, and checks that every request
belongs to an extent the create in progress took, starts at the model's mark
and ends at the page count the model computes from the size, so no page is
filled twice. At each config record of a create it checks that every extent of
the new namespace is clean up to its needed count and that no fill is
outstanding. A snapshot requester sends random addresses in every test and
checks namespace entries against the active configuration (or the one before
a flip in flight), extent entries of the packed namespaces, and every mark
against the model (a mark raised in the last four cycles may still read as
before).

``bft_cfg_check`` adds the fill handshake, one fill at a time, a done only for
an outstanding fill, a create commit only with every fill done, and the
snapshot rules (request held until its answer, dropped after, one one-cycle
answer per valid period).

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
       namespaces, bad stream maps, unsupported and unknown codes) with the
       journal counts starting near wrap-around, then translations with commits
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
     - six resets at random points of busy traffic
   * - clean_marks
     - fourteen creates whose last extents need 1, 2, 5, 257, 1,023 or 1,024
       pages, with 10% fill readiness and fill latencies up to 4,600 cycles;
       the pages filled must add up to exactly the pages needed
   * - snapshot_port
     - back-to-back snapshot requests from reset on (marks read 0 before the
       first REPLAY, requests wait for the sweep), while creates fill and
       commit and every cycle carries a translation

At seed 11 (also run with seeds 1 to 4) all twelve tests pass.
create_capacity_default makes 1,804 fills, clean_marks makes 26 fills of
16,655 pages, and snapshot_port answers 9,433 requests beside 51,390 checked
translations, with the longest wait 2,050 cycles (the sweep).
