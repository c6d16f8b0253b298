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

The unit is split into ``bft_cfg`` (queue, control, free-extent bitmap,
completions) and ``bft_cfg_tables`` (namespace table, extent RAMs and the
translation pipeline).

Tables
------

The namespace table has 32 entries per bank, in flops: active, size in LBAs,
base index into the packed extent table and extent count. The extent table
holds 2,048 entries of 11 bits per bank. A translation needs the extents of
its first and its last LBA in the same cycle, so each bank is kept as two
identical copies in ``bft_ram_1r1w`` wrappers, one read for each end of the
range. That makes four RAMs of 2,048 x 11 bits.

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
entry. A namespace of n extents therefore takes about n + 3 * ceil(n / 64)
cycles to build, at most about 2,150 cycles.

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
     - takes ceil(size / 2^20) extents, commits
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

Reset
-----

Reset clears the queue, the tables' control state, the epoch (0), the bank (0),
``cfg_io_enable`` and the free-extent bitmap (all free). ``s_cfg_ready`` is low
while ``rst_n`` is low and in the first cycle after it, and a descriptor
offered in that cycle is taken in the next. Translations are answered from the
first cycle after reset, with NS_INACTIVE for every namespace. The extent RAMs
are not cleared, because only entries of active namespaces are ever read.

Verification
------------

``make unit-cfg`` runs ``dv/unit/cfg/tb_cfg.cpp`` with assertions on and from
random initial state. Its model processes the operations in queue order, keeps
every committed configuration, and checks every completion, every record, the
epoch and bank in every cycle, the ``smap_wr`` pulse and a random translation
in most cycles against the configuration of the requested bank (old-bank
requests in the two cycles after each flip). A completion that needs
durability must come after the durable count reached its target.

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
