Design review
=============

The plan was reviewed before design work by reviewers who had no part in it.
They worked concrete cases through it (operations meeting on one state, full
queues, errors and resets in mid-operation) and recomputed its budgets. Every
fault below was shown with a failing case, and the plan was fixed. The last
column names the test or run that covers the fault, or says that none exists
yet. A top-level test named there runs in CI unless ``dv/tests/cases/top_long.list``
holds it, in which case it runs in ``make test-long``. Rows DR-16 to DR-21 come from a second review of the plan, and DR-22
to DR-26 from a review of the capacity rule, the summary address and the
split of the map-cache way compare. DR-27 to DR-30 come from a review of the
erase gate, wear leveling under load and the moment the capacity limit is
decided. DR-31 to DR-39 were found later, by cases run at the ports of the
built block at the capacity limit and with program failures.

.. list-table::
   :header-rows: 1
   :widths: 6 40 8 30 16

   * - id
     - failing case
     - severity
     - fix
     - covering test
   * - DR-01
     - With the free pool at reserve, pacing stops host writes. A host slot
       whose previous value lies in victim V waits in a partial group that
       never fills, so V never empties and GC hangs.
     - critical
     - Partial groups are padded and issued on FLUSH, when pacing stops host
       writes, and after a register timeout.
     - top/group_timeout, wbuf_alloc/pad_flush, pad_timeout and pad_pace_stop; the full case: top/pool_exhausted and top/dr01_pacing_stop
   * - DR-02
     - A checkpoint page copied from DDR holds BUFRES(s). After a cut, replay
       loads a slot number, the flushed value is lost and its superblock can
       be erased.
     - critical
     - Each map page is copied to DDR staging with every BUFRES(s) replaced
       by the slot's previous value (ordering rule 8).
     - jrnl/ckpt_round (COPY replaces BUFRES, checked by an independent decoder), jrnl/ckpt_reset; top/dr02_ckpt_copy
   * - DR-03
     - Mixed traffic keeps every die busy with reads, so programs and the
       forced journal program never run. Slots fill, writes stall and commits
       miss their bound.
     - major
     - Bounded suspend time, a passed-over program or erase goes next after a
       limit, urgent journal groups.
     - sched/starvation, sched/suspend_resume, top/suspend, top/mixed70, top/commit_busy; make measure-reconfig
   * - DR-04
     - Sequential commands in one granule wait for the whole map-cache latency
       of their predecessor, about 12 cycles each against a budget of 4.
     - major
     - The tracker releases a successor once the map cache has accepted the
       predecessor's last operation.
     - cmd_in same-granule streams at QD 64; make measure-read (sequential READs in one granule)
   * - DR-05
     - A relocation slot expects A in victim V. The host overwrites, V empties,
       is erased and reused, A is written again, and the stale relocation CAS
       succeeds.
     - major
     - A superblock is erased only when no live GC slot expects a PUA in it
       (ordering rule 6).
     - top/dr05_held_relocation
   * - DR-06
     - A journal unit's program fails while a later unit succeeds. Replay
       stops at the hole and loses flushed records.
     - critical
     - The failed unit and every later issued journal unit are issued again in
       order. The walk skips unreadable, foreign and out-of-sequence positions
       and the durable prefix counts every position of the stream.
     - wbuf_alloc/mj_durable, wbuf_alloc/mj_storm, jrnl/program_fail, top/journal_program_fail, jrnl/replay_rebuild_fail_s182, top/dr06_journal_fail_cut
   * - DR-07
     - Under full traffic the config record's journal unit waits behind many
       reads and a suspended erase, about 62,000 cycles.
     - critical
     - Urgent journal groups go ahead of reads, suspend erases and can be
       suspended only a bounded number of times.
     - sched/urgent, top/cfg_urgent, top/commit_busy; make measure-reconfig
   * - DR-08
     - With one-port macros and no write mask, a row read-modify-write loses
       the update of the operation before it, and an 8-unit WRITE costs 16
       array cycles.
     - critical
     - Whole-row reads and writes, a merging row buffer with whole-row
       forwarding, banking, and fills and write-backs counted in the budget.
     - mapc/same_row, mapc/random_mix, mapc/cex_row_forward,
       mapc/cex_bank_write_read, mapc/cex_evict_inflight, the map-cache
       pipeline model
   * - DR-09
     - A checkpoint round on the default geometry writes hundreds of thousands
       of units, and priority for map pages starves host programs for
       millions of cycles.
     - critical
     - Map-page programs get a die share, and CHECKPOINT completes at its
       round-start record and reports the root later.
     - jrnl/ckpt_stream, top/checkpoint
   * - DR-10
     - Held superblocks (spare, map/journal stream and reserve, second GC
       stream) take several of the small geometry's superblocks and push WA
       past 1.10 times the model's.
     - major
     - The spare and the map/journal reserve count inside the GC reserve,
       streams open lazily, and the held superblocks are listed.
     - make measure-wa-greedy and measure-wa-cb
   * - DR-11
     - GC lookups and relocation CASes walk cold map space. Allocating them
       needs 25 to 32 MSHRs and over one AXI read beat a cycle.
     - major
     - GC accesses that miss do not allocate and cost one beat each.
     - mapc/gc_race, mapc/gc_hot; make measure-gc-throughput
   * - DR-12
     - An epoch e+1 write flips and is flushed before the NS_RESIZE config
       record, which waited for an older write. A cut restores the old size
       with a live entry in a free extent.
     - critical
     - The config record is appended in the cycle the bank flips.
     - jrnl/config_force, jrnl/replay_rebuild (walked CONFIG records go whole on crep), cfg unit tests of the flip timing; top/dr12_resize_cut, top/epoch_record_order
   * - DR-13
     - A superblock opened just before a cut has programmed pages but its open
       record was lost, so replay frees it and its next programs hit written
       pages.
     - major
     - Replay marks free superblocks unclean, and an unclean superblock is
       erased before it opens.
     - sbt/pool (unclean superblocks erased before hand-out), jrnl/replay_rebuild (free superblocks loaded unclean); top/dr13_open_cut
   * - DR-14
     - A root block fails, roots move to the other block, which fills and is
       erased. A cut then leaves no valid root and replay formats the drive.
     - critical
     - Four root candidates, a root block erased only while another good
       candidate holds the newest root, failed candidates replaced.
     - jrnl/ckpt_root_fail, jrnl/ckpt_alternation, jrnl/replay_roots, top/dr14_root_fail
   * - DR-15
     - A commit waits for every older-epoch write of the namespace, which
       pacing can hold for over 56,000 cycles.
     - major
     - Commits wait for no command. The removed range goes to the trim engine,
       which ordering rule 2 places after older commands.
     - cfg/resize_random, cfg/back_to_back and cfg/delete (commits with
       no command dependency), trim/ns_fence (the unmap ordered after older
       commands); top/commit_busy, top/shrink_inflight, make measure-reconfig
   * - DR-16
     - After a first cut, REPLAY closes the old map/journal superblock and the
       journal continues in a new one. A FLUSH completes there, and a second
       cut comes before the next root. The second REPLAY takes the old root,
       stops where the first did and loses the flushed write. After a format
       no root exists, so the second REPLAY formats again.
     - critical
     - REPLAY writes a root that keeps the old checkpoint and journal span and
       names the start of the new journal before it completes and before GC
       starts, and a format writes a first root.
     - jrnl/ckpt_reset and the jrnl format tests (first root after a format), jrnl/replay_rebuild (root of the closing round); top/dr16_second_cut, top/replay_cut
   * - DR-17
     - With free superblocks at reserve + 1, two streams admit 256-unit WRITEs
       but only one can open a superblock. The other's slots hold BUFRES
       entries whose old units pin most victims, GC never empties one, and
       writes and FLUSH hang.
     - critical
     - Pacing grants host units only against PUAs already reserved in the
       stream's open or newly taken superblock, and each host stream keeps
       room for reprogramming after PROGRAM_FAIL.
     - top/dr17_reserve_streams
   * - DR-18
     - A superblock with a PROGRAM_FAIL closes while its last host group is
       still queued. GC skips the BUFRES entries, the count reaches zero, the
       erase is queued, and then the program completes and its flips point
       into the erased superblock.
     - critical
     - A superblock is a GC candidate only when it is closed and no live slot
       has its destination PUA in it, and ordering rule 6 adds the same
       condition.
     - top/dr18_fail_queued
   * - DR-19
     - DIE_RETIRE moves the next journal position from die 5 to die 6. After
       a cut, REPLAY still walks the old die population, finds die 5's
       position erased and stops before the config record.
     - critical
     - The replay walk ends only after a full stripe of erased positions.
       Until then it skips erased positions and accepts only the next expected
       sequence number.
     - jrnl/replay_rebuild (walk over holes, reissued copies and superblock ends, stop after a stripe of erased units); top/dr19_retire_walk_cut (DIE_RETIRE, the journal moved into a superblock opened without the die, FLUSH, cut during the drain, REPLAY)
   * - DR-20
     - DIE_RETIRE drains host data through the P2L, but checkpointed map
       pages and roots on the die are not referenced by the L2P and stay
       there. After the die is taken out, REPLAY cannot read them.
     - critical
     - Before the drain completes, every live map/journal-stream unit on the
       die is rewritten, a checkpoint round finishes, and the valid roots are
       placed on other dies.
     - top/dr20_retire_io, top/dr20_retire_victim, top/dr20_retire_root and
       top/dr20_retire_cut. dr20_retire_victim passes. In dr20_retire_root the
       check passes (the root die drained and unreadable, REPLAY recovers
       every flushed write) and the test then fails when host writes stall at
       the GC pool floors; dr20_retire_io and dr20_retire_cut stall there
       before the die is made unreadable
   * - DR-21
     - A shrink inside one extent is recorded, then power is cut before the
       background unmap finishes. REPLAY restarts unmaps only for removed
       extents, so old entries stay mapped and a later grow exposes them.
     - major
     - The removed LBA range, including a partial extent, is recorded as
       unmapping in the config record and the config snapshot until its
       unmap records are durable, and REPLAY restarts its unmap.
     - cfg/grow_after_shrink (a grow waits for the release and fills only
       above the mark), cfg/replay_ports (an unmapping range loaded from the
       snapshot or replayed restarts its unmap); top/dr21_shrink_grow
   * - DR-22
     - A full drive under a capacity rule that holds out only the reserve
       never gets free superblocks above GC_TUNE high, so GC copies full
       victims that free nothing and pacing stops every WRITE.
     - critical
     - The rule also holds out the free superblocks up to the high level
       that pacing applies, and keeps a spare of g units per data
       superblock so that by pigeonhole a victim always frees the GC gain.
       NS_CREATE, a grow, GC_TUNE and DIE_RETIRE are checked against it, a
       USER_CAPACITY that breaks it holds host commands off, and a drive
       that falls below it by grown bad blocks is write-protected at a
       floor of a quarter of the spare.
     - cfg/capacity_rule (creates, grows, GC_TUNE and DIE_RETIRE at and past
       the limit, status and write-protect after bad blocks and retired
       superblocks), csr/capacity, cmd_in/error_completions (WRITE_PROTECT),
       sbt/pool_counts (bad blocks and retired superblocks of the pool
       against an independent count after factory and grown marks, a
       retired die, RETIRED loads and format); top/cap_refusal (every
       earlier over-capacity configuration refused unchanged) and every
       small-pool top-level test at the tightest legal pool and GC_TUNE;
       top/spare_write_protect (five grown bad blocks at
       the limit: spare-low while host commands go on, write-protect at the
       floor across a power cycle, and its end by a shrink),
       top/badmap_replay (grown bad blocks from a checkpoint and from the
       journal alone restored by REPLAY, with the rule's levels)
   * - DR-23
     - Credits earned by GC admit a 256-unit WRITE on a stream with 16 units
       of room. A GC stream takes the last superblock above the reserve, the
       other 240 slots wait for a superblock the pool refuses, and their
       previous values pin every victim. A DIE_RETIRE drain can also take the
       last GC reserve superblock.
     - critical
     - Credits only against room already bound to the stream, and the drain
       is paced like host writes and never takes the GC reserve. A READ or
       WRITE that cannot enter its queue waits on s_cmd, so a held WRITE
       never keeps the old bank of a commit.
     - top/dr17_reserve_streams and top/dr01_pacing_stop at the tightest
       legal pool, top/dr20_retire_io (DIE_RETIRE under random writes at the
       tightest legal pool); cmd_in/paced_write_flip
   * - DR-24
     - A closed superblock's summary program fails, or its die is retired.
       Its last good positions, computed from the new bad map, now fall on
       host data, and GC parses host data as P2L, so the victim never
       empties.
     - critical
     - The summary address is kept in the superblock table, the close record
       and the table snapshot, REPLAY restores it, and GC reads the summary
       from it. A summary whose program fails is written again on the
       map/journal stream before its superblock closes, so the close record
       carries the new address. A die drain copies every summary with a
       unit on the die, and a map/journal superblock is released only after
       the summaries it holds are copied, each copy set by a SUMMARY_SET
       record. A victim that a summary leaves with live units is scanned
       rather than held
     - wbuf_alloc/summary_fail (SB_CLOSE carries the summary address, or
       UNMAPPED after a failure), jrnl/ckpt_round and
       jrnl/replay_rebuild_cut (SBT unit 2 written, then the addresses
       restored from it and the walk), sbt/sld_rcnt;
       top/dr24_summary_fail (a summary program fails, then GC of its
       superblock with no map scan), top/dr24_retire_summaries (DIE_RETIRE
       of the die that holds the summaries, the die unreadable across a
       power cycle, every superblock collected with no map scan),
       top/summary_fail_cut (a failed summary written again, a cut before
       GC erases its superblock, REPLAY, GC of every superblock with no map
       scan), top/summary_reclaim (the map/journal superblock that holds a
       summary written again is reclaimed and erased, then GC of the data
       superblock with no map scan), top/summary_set_record (every
       SUMMARY_SET record on NAND against the formats and the reference
       model); top/summary_uncorrectable (the map scan after an unreadable
       summary), top/gc_summary_missing (a summary that misses live units,
       then the map scan), top/mj_retire_open (no map/journal unit on a die
       after its retirement), wbuf_alloc/summary_rewrite, sbt/summary_set
   * - DR-25
     - After a cut, GC reads the summary positions of a superblock that was
       open at the cut, finds them erased, and either hangs or falls back to
       a 7.5 GB map scan per victim.
     - critical
     - REPLAY's count rebuild also rebuilds the P2L of each superblock open
       at the cut (up to 16) in a P2L area, and before its closing round
       REPLAY writes each on the map/journal stream as that superblock's
       summary, sets its address with a SUMMARY_SET record and copies every
       summary that a map/journal superblock holds
     - top/dr25_open_cut_summary (host and GC superblocks open at a cut,
       then GC of every superblock with no map scan), top/dr25_double_cut
       (the same with a second cut right after REPLAY), top/dr25_cut_in_replay
       (the same with cuts inside REPLAY), top/summary_fail_cut (a summary
       written again on a map/journal superblock across a cut),
       top/summary_set_record (the SUMMARY_SET records of the rebuild
       checked against the formats and the reference model),
       top/p2l_open_cut (each rebuilt P2L area against the NAND and
       reference models), jrnl/replay_rebuild_cut and replay_rebuild_fail
   * - DR-26
     - With the way compare and the hit select in separate stages, a fill's
       last row lands, the line becomes valid and MSHR ``m`` is released in
       the cycle an UPDATE that matched ``m`` moves from compare to select.
       The UPDATE joins a free or reused MSHR, and its write is lost or
       lands in another segment.
     - critical
     - Every change of a tag, the line state or an MSHR, the fill's valid
       line and the MSHR release included, enters arbitration as an event
       and is made in the select stage. The change that select makes in a
       cycle is forwarded into the compare result registered in that cycle.
       The pipeline model carries the new stage and the events.
     - make model (mapc_pipeline with the select stage; the copy without the
       forward fails); mapc/dr26_fill_stage (a fill landing, its fill event
       and its release meet an UPDATE in arbitration, tag read, compare and
       select, checked against the map model; a copy of the RTL without the
       release forward fails it)
   * - DR-27
     - An emptied victim waits for the journal's ordinary progress. A
       16-unit journal group becomes durable about every 8,000 records, four
       small-geometry superblocks of writes, so two to four victims sit
       outside the pool and WA rises. With the host idle and waiting victims
       counted as victims in flight, GC takes no new victim, the host earns
       no credit, neither force condition comes, and the block hangs.
     - critical
     - The wait is bounded by a register-set time and a register-set number
       of waiting victims, besides the GC floor, and one force serves every
       waiting victim and the read fence. The WA run uses the reset values.
       Not built yet: the erase gate still forces a journal close for each
       emptied victim, so a victim waits only for that close and the hang
       cannot occur, at the cost in WA that the known issues give
     - none yet; the gate that exists is covered by top/gc_idle_quiet and
       top/gc_checkpoint
   * - DR-28
     - USER_CAPACITY at the limit, a grown bad block, a power cut: REPLAY
       restores the bad maps, the limit is decided again below
       USER_CAPACITY, and I/O is never enabled, reads included.
     - critical
     - USER_OVER is set only by the first limit pass after a firmware change
       (USER_CAPACITY, MJ_RECLAIM, the geometry or a GC_TUNE commit) and
       cleared by any pass that finds the limit covering USER_CAPACITY
       again. A limit that falls through grown bad blocks or retired
       superblocks, in service or at REPLAY, gives spare-low and
       write-protect. During REPLAY the passes keep the losses of its start
       and apply the restored ones when it completes
     - top/dr28_cap_replay (capacity at the limit, grown bad blocks, power
       cycle: READs served, WRITEs write-protected, spare-low raised, and a
       firmware write above the limit holding I/O off), cfg/capacity_decide,
       cfg/capacity_replay
   * - DR-29
     - A wear-leveling turn relocates a 98%-valid victim while pacing is on.
       Credits come in proportion to the victim's free fraction, so the host
       runs at about 2% of its rate for the whole move (about 200,000
       cycles small, 37 million default), and a commit during it breaks the
       p99.9 budget.
     - major
     - The named victim moves on one GC context at a register-set rate of
       named units per space unit, while the other context collects for
       space, and not while the host is stopped at the reserve. Not built
       yet: GC holds a named victim back while it collects for space, so no
       move throttles the host, and no move happens under sustained writes
     - none yet; top/wl_static_skew and top/cov_wl_move cover moves with the
       host at rest
   * - DR-30
     - A check of one free superblock above the floor passes, but the cold
       stream's new superblock has a grown bad block or a retired die and
       holds fewer units than the victim's valid count. It fills with units
       still left, the next superblock is below the floor, the victim never
       empties, and the block hangs with every stream open.
     - critical
     - The start check counts good units of free superblocks above the floor
       plus the cold stream's open room against the victim's valid count,
       and the capacity rule holds that room. Not built yet, together with
       DR-29: a named victim starts only while GC is idle
     - none yet
   * - DR-31
     - At the capacity limit with a short GROUP_TIMEOUT, or a FLUSH, the GC
       streams' partial groups are padded like host groups, and a GC group
       can never hold more units than GC_BUF_COUNT. Relocation then writes up
       to sixteen units per unit moved, the victim never empties before the
       pool is at its floors, and the block hangs with FREE_SBS at 1.
     - critical
     - GC groups are padded only when bft_gc has no relocation on its way
       (no lookups out, no summary pass, no read waiting for placement), never
       on a timeout or a FLUSH. GC_BUF_COUNT below 32 is refused at the
       register, so each GC stream can fill a four-plane group.
     - top/gcpad_timeout, top/gcpad_bufs (GROUP_TIMEOUT 4, see DR-35),
       csr/write_readback
   * - DR-32
     - DIE_RETIRE at the capacity limit pads the open host superblocks at its
       commit under units that pacing already admitted, so the host owes
       superblocks that no floor holds, GC's take is refused and the opener
       never offers the host's request.
     - critical
     - A host stream is padded for the retirement only in cycles in which no
       admitted unit is waiting for it, so the room of admitted units stays
       bound. The open GC streams are still padded at the commit.
     - top/pace_retire_limit and top/pace_retire_gc_pad; top/limit_retire
       (see DR-35)
   * - DR-33
     - A PROGRAM_FAIL status arrives while later pages of the same block are
       already queued in bft_sched, or are built before the allocator takes
       the mark, and they are programmed into the failed block.
     - major
     - Each channel of bft_sched keeps fences per die: the block of a
       group program's PROGRAM_FAIL and its failed planes, cleared by an
       erase of the block (DR-38). A group program that meets a fence is sent
       without the fenced planes, so every good plane keeps its page order,
       and its status comes back as an internal ABORT. A group with no plane
       left is not sent and is aborted at once. The walker re-places the
       units of an aborted group, runs map/journal recovery and the summary
       rewrite, and sends no bad mark.
     - sched/fence, sched/fence_random, wbuf_alloc/summary_fail,
       top/pfail_stripe, top/pfail_die, top/pfrand_pool, top/pfrand_wide,
       top/pfrand_cut
   * - DR-34
     - Program failures on every die of a superblock leave it with no good
       block, and the allocator offers a PROGRAM with an empty plane mask.
     - major
     - A context whose good map becomes empty treats its page as the last
       one. The group being built is issued with its mask, and the fence of
       DR-33 places its units again. The context then closes without a
       placement: a data superblock with its summary rewritten on the
       map/journal stream, a map/journal superblock as at its last page.
       Priority GC (DR-37) empties the superblock and its erase retires it.
     - wbuf_alloc/fail_all_bad, top/pfail_open_retire, top/pfail_retire;
       top/pfrand_plane1 still fails, see the README known issues
   * - DR-35
     - At the capacity limit with GROUP_TIMEOUT 4, every host unit gets a
       group of its own, and the timeout pads it while admitted units still
       wait for the context, so their room goes to pads. Pacing also sees an
       admission about six cycles late, and in that time units can reach
       several host contexts that have no room, or have never been used
       (host_fit leaves those out), each owing a whole superblock. After a
       DIE_RETIRE has padded every host stream to its close this happens
       with two contexts at a spendable count of 3. host_need then takes the
       last superblock above the GC floor, GC's take is refused at FREE_SBS
       1 and the host waits for GC for good.
     - critical
     - A host group is padded on GROUP_TIMEOUT only in cycles in which no
       admitted unit waits for its context. bft_alloc counts the host
       contexts with nothing pending whose next unit owes a superblock
       (host_owe, unused contexts included). While the spendable count is
       not above host_owe + 1, pacing counts each unit admitted in the last
       ten cycles as if it took a superblock and admits another only while
       the spendable count stays above that count plus two, so GC keeps its
       take whichever contexts the admissions reach.
     - top/gcpad_bufs, top/gcpad_levels (GC_BUF_COUNT 32 to 64, GROUP_TIMEOUT
       1 to reset), top/limit_retire (seeds 1, 8, 9 and 14)
   * - DR-36
     - With DR-35 mended, a DIE_RETIRE at the capacity limit still hangs
       when drain victims keep relocating into the GC streams with the pool
       at the reserve: a GC take leaves the spendable count at 1, the
       map/journal stream then opens its parked successor and takes the last
       superblock, and GC's next take is refused with FREE_SBS at 0. The
       drain frees nothing and had no pacing of its own.
     - critical
     - A drain victim is sent only while the spendable count is above the
       reserve plus one, or while GC is starved, and the host is held back
       while one waits, so GC raises the pool for it. The admission bound of
       DR-35 is one higher while the map/journal successor is parked,
       because the spendable count holds it as free and opening it takes
       nothing from the pool (limit_retire seed 7).
     - top/limit_retire (seed 1 in CI, seed 14 in make test-long; seeds 2
       and 7 were run too), top/dr20_retire_io
   * - DR-37
     - A superblock with a PROGRAM_FAIL is queued for priority GC, but GC
       asks for victims only below the low watermark. With room to spare it
       is never collected, so its data stays on a failed block, and one left
       with no good block is never erased, never retired, and CAP_LIMIT
       never follows the capacity rule.
     - major
     - bft_sbt gives a registered prio_wait while its priority queue holds a
       superblock. GC then asks for a victim at any pool level, with a gain
       above the capacity, which the victim index meets only from the
       priority queue. A none backs off 1,024 cycles and does not mark GC
       starved. Above low the host is not paced, as for any victim between
       low and high.
     - top/gcprio_pool_full, top/pfail_retire, sbt/priority_only
   * - DR-38
     - With one fence per die, a PROGRAM_FAIL in a second block of the die
       replaces the fence of the first while groups for the first are still
       queued, and they program its failed plane. Two failures on one die in
       two open superblocks are ordinary under the corner case of a program
       failing while other dies have programs in flight. The walker's list of
       its last four marks, which kept a repeat failure from being marked
       twice, has the same hole.
     - major
     - The die keeps one fence per open superblock context, and prg carries
       the context. A context programs its blocks of a die in order through
       one list and never goes back to a block it has left, so its fence is
       replaced only when no group for the older block is left. Every failed
       block therefore stays fenced, no PROGRAM_FAIL repeats a failed plane,
       and the walker marks every one.
     - sched/fence, sched/fence_random, wbuf_alloc/summary_fail,
       top/pfmulti_page2, top/pfmulti_plane1
   * - DR-39
     - Program failures take both blocks of the open map/journal superblock
       X (two dies of one plane) before its middle page, where the stream
       names its successor. The stream closes X and opens Y, and the
       recovery round copies the failed journal units into Y, but no
       NEXT_MAP_SB record inside X names Y. A FLUSH completes on units that
       the replay walk cannot reach, and after a cut REPLAY loses them, takes
       data superblocks opened in Y's records as free and erases them. X
       also stays in the pool after its release instead of being retired.
     - critical
     - bft_jrnl watches the stream for an entry into a superblock that no
       durable NEXT_MAP_SB names and then holds the durable count (FLUSH,
       config completions and GC erases) at that position until a
       checkpoint round that starts after it has written its root, whose
       CKPT_START lies past the entry. It asks for that round at once. The
       partial map/journal groups of the recovery round and of the dead
       superblock are padded at once. A map/journal superblock with no good
       block is reclaimed whatever MJ_RECLAIM says, and its release queues it
       for priority GC, whose erase retires it.
     - top/mjlost_journal, top/mjlost_ckpt, top/mjlost_regs,
       top/pfrand_plane1, jrnl/reach_hold
