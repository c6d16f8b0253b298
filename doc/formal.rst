Formal proofs
=============

Five properties of the design are proved with SymbiYosys: the compare-and-swap
through the map cache data path, on which every relocation and flip depends,
the epoch commit of the config unit, the order in which the front end hands
host commands to the map cache and completes FLUSHes, the exclusive ownership
of write-buffer slots and free superblocks, and the time a victim selection
takes. Each proof has its own folder under ``dv/formal`` with a ``.sby`` file
and a wrapper that drives the module with free inputs. ``make formal`` runs
them and prints one line per proof with its verdict, the engine and depth of
each task, and the time. It fails when a proof fails, when induction or a
cover does not close, and when sby cannot run.

The same properties are written as concurrent SVA in ``dv/sva``, one checker
and one bind file per proof (``bft_formal_mapc_*``, ``bft_formal_cfg_*``,
``bft_formal_cmd_order_*``, ``bft_formal_id_owner_*`` and
``bft_formal_victim_bound_*``), so they are also checked in the top-level
testbench, which compiles every file there, and in every unit test that
compiles them. Yosys takes only immediate assertions and single-expression
``assert property``, so the proof wrappers keep their own copy of each
property as immediate assertions. With the first two checkers compiled in,
the map cache and config unit tests pass (20 and 21 tests), and each checker
fired on a fault planted by hand in a copy of the unit: ``a_row_kept`` and
``a_old_value`` when the row buffer no longer forwards, ``a_xlat_status`` when
the translation bound check lets the first LBA past a namespace through.

.. table:: Results of ``make formal`` (wall time on a shared machine)

   ================== ============= ============ ============================== ======
   proof              module        engine       depth                          time
   ================== ============= ============ ============================== ======
   mapc_cas           bft_mapc_data smtbmc yices bounded, depth 8, and a cover  349 s
   cfg_epoch          bft_cfg       smtbmc yices unbounded, k-induction, k = 4  44 s
   cmd_order          bft_cmd_in    smtbmc yices bounded, depth 10              23 s
                      ordering core
   id_owner (slots)   bft_wbuf_free smtbmc yices unbounded, k-induction, k = 1  3 s
   id_owner (pool)    bft_sbt_pool  smtbmc yices unbounded, k-induction, k = 2  63 s
   victim_bound       bft_sbt_table smtbmc yices bounded, depth 24              154 s
                      bft_sbt_vix
   ================== ============= ============ ============================== ======

.. table:: Properties of the new proofs and their SVA checks

   ============================================ ============ ==========================
   property                                     proof        SVA assertions
   ============================================ ============ ==========================
   map operations on one unit in command order  cmd_order    ``a_unit_order``
   FLUSH completes after every earlier WRITE    cmd_order    ``a_flush_after_writes``,
                                                             ``a_flush_known``
   no slot id handed out twice                  id_owner     ``a_take_once``,
                                                             ``a_free_owned``
   no slot id lost                              id_owner     ``a_none_lost``
   no superblock handed out twice               id_owner     ``a_got_once``,
                                                             ``a_pool_once``,
                                                             ``a_exclusive``
   no superblock lost, free count exact         id_owner     ``a_none_lost``,
                                                             ``a_free_count``
   victim answer within 80 cycles               victim_bound ``a_answer_bound``
   idle victim answer within 15 (19) cycles     victim_bound ``a_idle_bound``
   no victim answer without a request           victim_bound ``a_answer_asked``
   ============================================ ============ ==========================

The cover of ``mapc_cas`` reaches a successful and a failed CAS on a known row
at step 6, so its assumptions leave room for both outcomes.

Compare-and-swap through the row buffer
---------------------------------------

The proof runs on ``bft_mapc_data``, the row read, compute and row write
stages with the four-entry row buffer that merges operations on one row. The
wrapper feeds it the passes that the way compare builds for a cache hit: entry
operations (UPDATE, CAS, GC_CAS, RAW_WRITE, LOOKUP and GC_LOOKUP) read from the
array, segment UNMAP passes and bare results, in any order and to any of the
16 rows of two lines (every bank twice), with free back-pressure on the result
stream. The line engine's reads and fills compete for the banks in any cycle,
except that no fill writes the line of the tracked row, because bft_mapc never
refills a line that has work in the pipeline.

One row is tracked. The wrapper keeps the passes in acceptance order and a
shadow copy of the tracked row, learnt from its first result and updated from
each later result in acceptance order. The properties are:

- every result belongs to an accepted pass and comes out in acceptance order
  (a sequence number rides in the context field),
- the row that a result of the tracked row sees equals the shadow, so no
  update is lost or read stale through the row buffer, the forwarding and the
  bank arbitration,
- the old value of an entry operation is the entry before it,
- a CAS or GC_CAS succeeds exactly when the entry equals its expected value,
  and the following results show that it wrote the new value only then,
- UPDATE and RAW_WRITE always write, and a result carries the new value.

The proof uses these reductions:

- The RAM model keeps word 0 of each bank exactly and reads zero elsewhere.
  The data path compares row addresses only for equality, so the tracked row
  at word 0 of a free bank stands for any row.
- Entry values are moved and compared for equality only, so they are drawn
  from four values (0, 1, 0xFFFF_FFFE and UNMAPPED).
- Passes, line engine reads and fills go to rows of two lines, so that every
  pass either meets the tracked row or shares a bank with it.
- The MSHR buffer side (fill data and MSHR buffer reads) is tied off, as it
  never reaches an array row, and so are the write-back and copy fields of the
  passes.

The proof is bounded. Depth 8 from reset brings three results of the tracked
row out of the result stream, enough for a run of operations on that row to
write the row buffer, be forwarded, wait behind a stalled result and drain to
the bank. Two faults planted by hand in a copy of the module show what that
depth reaches. With forwarding from the row buffer removed the proof fails at
step 6, and with a drain allowed for the row held by the compute stage it fails
at step 7.
We also tried k-induction with invariants that tie the queue to the stages and
the shadow to the row buffer and bank, but the induction step did not finish
in ten minutes, so it is not part of the run.

Left out: the tag read and way compare, the MSHR lists and their replay after
a fill, the one-beat non-allocating GC_CAS that goes to DDR on a miss, and
eviction. Those are covered by the Murphi model of the pipeline (see `Model
checking`) and by the map cache unit tests.

Epoch commit
------------

The proof runs on the whole ``bft_cfg`` with its tables, the clean-mark engine,
the unmap sequencer and the snapshot port, and every neighbour free: the
config queue, the journal's ready and counts, the replay and checkpoint
handshakes, the trim and fill ports and translation requests. The extent RAMs
are replaced by a model that returns a free value on every read, which covers
any content the real RAM could hold. Replayed records and snapshot loads are
held off (``crep_valid`` and ``cld_valid`` are low), so REPLAY formats. The
properties are:

- the bank select flips at the clock edge that accepts the config record of a
  commit, and never otherwise (a release record does not flip),
- the epoch advances by exactly one per commit and holds otherwise,
- a commit record carries the next epoch and a release record the current one,
- only one operation is in commit at a time: from the accepted record until
  that operation's completion is posted, no other record is offered,
- no operation writes the namespace table of the active bank except a release,
  so a translation issued after the flip, which carries the new bank, sees the
  table built for that commit until the next flip.

Five state invariants make these inductive: no replay in progress, no snapshot
load state, a record is offered only from the commit state of an operation or
the record state of a release, a release stays in its own states, and an open
commit is in the target, durable, copy-back or done state.

The SVA checker adds what the proof leaves to simulation. It models the
committed state (active flag and size) of every namespace from the operations
in queue order and checks the status of every translation against it, with
the old bank checked against the state before the flip until the banks are
synchronised. A replayed record or snapshot load makes the model unknown until
the namespace is committed again.

Left out: replay (a replayed commit flips without a record and a snapshot
load sets the epoch), extent writes, which go to both banks at entries that no
active namespace uses, and the journal durability that ends a commit.

Command order in the front end
------------------------------

The proof runs on the ordering core of ``bft_cmd_in``: the tracker
(``bft_cmd_tracker``) with its granule buckets, issuing vector and flush
filters, the read and write wait queues (``bft_cmd_queue``), unit issue
(``bft_cmd_issue``) and the flush generations (``bft_cmd_flush``), wired as
in the unit. The wrapper replaces decode and translation with a stage that
takes a free READ, WRITE or FLUSH each cycle and hands READs and WRITEs to the
tracker two cycles later with a successful translation, as ``bft_cfg`` would.
The map cache's ready, the read-pool entries, the slot list, pacing, the
journal counts and ``wbuf_gen_busy`` are free. A WRITE completes (its
``wdec``) in any cycle after its last UPDATE was accepted. The properties are:

- map operations on one unit are accepted by ``bft_mapc`` in the order in
  which their commands were accepted, whatever the mix of READs and WRITEs,
- a FLUSH completes only after every WRITE accepted before it has completed,
- a FLUSH never completes without a FLUSH pending.

These are rules 1, 3 and 4 in the Ordering section of "bft_cmd_in: host front
end".

One unit is watched, chosen freely at the start. The wrapper keeps the tags of
the commands that cover it in acceptance order and checks that each map
operation on that unit belongs to the oldest of them. For the flush rule it
keeps, for every pending FLUSH, the set of WRITEs that were open when it was
accepted, and a WRITE leaves every set when it completes, so a tag reused by a
younger WRITE is never taken for the older one.

The proof uses these reductions:

- Wait queues of two entries (``DEPTH`` 2) instead of eight, and eight tags,
  which the wrapper reuses as soon as a READ has issued its last LOOKUP or a
  WRITE has completed. Decode only lets a command go when its queue has room,
  as the unit does.
- Commands of one or two units, at units below 1,024 of two extents. Their
  granules differ in bits 0, 1 and 12, so the bucket hash still collides
  (granules 2 and 4,096 share a bucket) and a bucket can hold a stale tag.
- The bucket RAMs start with any content. Registers without reset start at
  zero, which the unit never relies on.

The proof is bounded, at depth 10 from reset. That depth lets two commands
meet on one granule through the tracker bypass, wait in their queues and
issue, and lets a FLUSH follow a WRITE to completion. Each step past 10 costs
more than a minute on a loaded build machine. A fault in a copy of the tracker that
drops the bucket bypass from stage T to stage R fails the ordering property at
step 7, and a fault in a copy of ``bft_cmd_flush`` that lets a FLUSH leave its
wait state with WRITEs of its generation still counted fails the flush
property at step 6.

Left out: TRIM and its active-trim table, errors from decode and translation
(they never reach the queues), extent crossing, the read pool and the
completion merge. The SVA checker covers the full unit instead. It gives every
command a sequence number at decode, checks that the map operations on each
unit are accepted in nondecreasing sequence, and checks on ``m_cpl`` that
every WRITE accepted before a FLUSH, and completed with OK, has its DONE
before the FLUSH's DONE. A WRITE that fails may complete after the FLUSH.

Exclusive ownership of slots and superblocks
--------------------------------------------

Two lists hand out ids that their owners give back later: the write-buffer
slot lists of ``bft_wbuf`` (``bft_wbuf_free``, one for host slots and one for
GC slots) and the free superblock pool of ``bft_sbt`` (``bft_sbt_pool``). The
proof has one task for each. In both, the wrapper keeps a shadow bitmap of the
ids handed out, and the neighbour gives back only an id that it holds.

The slot task runs ``bft_wbuf_free`` with eight ids starting at 5 (``BASE`` 5,
``COUNT`` 8, ``PTR_W`` 3), with free hand-out, free ``active`` and
``fresh_limit``, and frees of held ids in any order. The properties are:

- no id is handed out while it is held,
- the free list holds exactly as many ids as are not held (fresh range,
  recycle RAM window, fetch register and prefetch queue together),
- a watched id, chosen freely, is in exactly one place: the fresh range, the
  recycle window, the fetch register, the prefetch queue or a holder.

The list moves ids without looking at them, so the watched id stands for every
id, and with the count no place can hold an id outside the range. Pointer
invariants (write pointer equal to read pointer plus count, prefetch count and
fetch register within three) make the proof inductive at k = 1.

The pool task runs ``bft_sbt_pool`` with its erase sequence, every neighbour
free, and a pool of one to six superblocks (``reg_geom_blocks`` 2 to 7). A
return (``ret``) comes only for a superblock handed out, a format only while
the pool is quiet, and a REPLAY load only while the pool is idle. The shadow
records superblocks handed out on ``got`` (or loaded as in use) and those that
a take retired. The properties are:

- a superblock is in at most one of the four erase-count bitmaps,
- ``got`` never hands out a superblock that is held, retired or still in the
  pool,
- every superblock from 1 to ``reg_geom_blocks`` - 1 is in exactly one place:
  the pool, the take in progress, a holder or the retired set,
- the free count equals the number of superblocks in the pool.

Superblock numbers are built from three bits, so the 1,024-bit bitmaps fold to
eight bits, and registers without reset start at zero. The pool task is proved
by k-induction at k = 2 with these invariants: the shadow sets lie inside the
pool range, the vector latched for the find-first holds only pool superblocks
until the pick, and each find-first stage points at a set bit of that vector.

Faults planted in copies of the RTL make both tasks fail. When the recycle
count of ``bft_wbuf_free`` goes up on a free that meets a fetch, instead of
holding, the slot task fails its count and pointer invariants (induction fails
at once, and a bounded run finds the phantom id from reset at step 10). When a
pick leaves the superblock in the bitmap of superblocks at the mean erase
count of ``bft_sbt_pool``, the pool task fails because the superblock of the take in
progress is still in the pool.

The SVA checkers are bound to every ``bft_wbuf_free`` and ``bft_sbt_pool`` at
full size and check the same properties with a shadow bitmap of all 4,096
slots and all 1,024 superblocks, from the first format on for the pool.

Victim selection bound
----------------------

The specification gives the time from ``vic_req`` taken to ``vic_rsp`` in the
Victim index section of "bft_sbt: superblock table": 15 cycles with the
index idle and a victim found, 7 with the index empty, 4 more with a priority
attempt first, and with moves and closes queued up to 5 more for the held move
and the pipeline, 4 per queued move and 3 per queued close, "so at most about
80". The checker takes 15 (19 with a priority or named attempt) for a request
that finds everything idle and 80 for any request.

The proof runs on the table pipeline (``bft_sbt_table``) and the victim index
(``bft_sbt_vix``) behind the arbitration of ``bft_sbt``: the selection's own
SELECT first, then queued closes while the index has room, then any other
operation while no selection runs and the index has room. Table rows and
bucket rows read from RAM are free, so every move, count class and selection
outcome can occur. Closes arrive freely on an eight-entry queue that never
overflows, and at most eight are queued or arrive while a selection runs,
because each of the eight open superblocks closes once and no superblock can
be taken meanwhile. The properties are:

- every request taken is answered within 80 cycles,
- a request taken while the index, the table pipeline and the close queue are
  idle, with no close arriving, is answered within 15 cycles, or 19 with a
  priority or named attempt first,
- no answer comes without a request.

The proof uses the small geometry (8 dies, 4 planes and 16 pages, 2,048 units
per superblock, which fixes the count classes), superblock numbers built from
three bits, so that rows and masks fold to eight bits, and zero for registers
without reset.

The proof is bounded, at depth 24 from reset, which covers requests taken in
the first cycles after reset with the index idle or holding the moves of a few
operations. The 80-cycle bound is not reached at that depth, so it is checked
only by the SVA checker in simulation. We also ran the same wrapper
unbounded with abc pdr, which had not closed after 17 minutes, so it is not
part of the run. With a fault in a copy of the index that inverts the
moves-pending term of the drain condition, a selection waits forever and the
proof fails at step 17.

The SVA checker applies the same bounds at full size in every testbench that
binds it.
