Formal proofs
=============

Two properties of the design are proved with SymbiYosys: the compare-and-swap
through the map cache data path, on which every relocation and flip depends,
and the epoch commit of the config unit. Each proof has its own folder under
``dv/formal`` with a ``.sby`` file and a wrapper that drives the module with
free inputs. ``make formal`` runs them and prints one line per proof with its
verdict, engine, depth and time. It fails when a proof fails, when induction
or a cover does not close, and when sby cannot run.

The same properties are written as concurrent SVA in ``dv/sva``
(``bft_formal_mapc_check.sv`` with ``bft_formal_mapc_bind.sv``, and
``bft_formal_cfg_check.sv`` with ``bft_formal_cfg_bind.sv``), so they are also
checked in every unit test that compiles those files. Yosys takes only
immediate assertions and single-expression ``assert property``, so the proof
wrappers keep their own copy of each property as immediate assertions. With
both checkers compiled in, the map cache and config unit tests pass (20 and 21
tests), and each checker fired on a fault planted by hand in a copy of the
unit: ``a_row_kept`` and ``a_old_value`` when the row buffer no longer
forwards, ``a_xlat_status`` when the translation bound check lets the first
LBA past a namespace through.

.. table:: Results of ``make formal`` (wall time on a shared machine)

   ========== ============= ============ ============================== ======
   proof      module        engine       depth                          time
   ========== ============= ============ ============================== ======
   mapc_cas   bft_mapc_data smtbmc yices bounded, depth 8, and a cover  284 s
   cfg_epoch  bft_cfg       smtbmc yices unbounded, k-induction, k = 4  43 s
   ========== ============= ============ ============================== ======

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
