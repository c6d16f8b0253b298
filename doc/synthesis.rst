Synthesis
=========

The design is synthesized for ASAP7 with the OpenROAD flow scripts and timed
with OpenSTA at 575 MHz (1,739 ps) at the slow corner. ``make synth`` runs the
flow's Yosys synthesis on ``bft_top`` and ``make synth SYNTH_TOP=<unit top>``
on any unit alone at full size. Layout (``make pnr``) is a separate step,
described under Layout below.

How it runs
-----------

``syn/run_synth.sh`` calls the flow's ``synth`` target with ``syn/config.mk``
(slang front end, ``SYNTH_ARGS = -noabc``, hierarchical synthesis), then
OpenSTA with ``syn/sta.tcl`` on the netlist, then ``syn/report.py``, which
prints one line of cells, macros, area and slack and the failing endpoint
groups. The run fails when a tool is missing, when Yosys or OpenSTA fails, when
a report section is missing and when a report line does not parse. Everything
goes to ``$(BUILD)/syn/<design>``. The include directories are taken from
the ``+incdir+`` lines of ``rtl/bft.f``, so a unit that includes another
unit's header builds the same way in synthesis as in simulation.

With ``STA_REPAIR=1`` the timing step runs in OpenROAD instead. After the
first report it runs the flow's design repair on the unplaced netlist
(``repair_design -pre_placement``), which buffers high-fanout nets by drive
alone because there are no wire lengths yet, and times the netlist again. The
summary then has a second line, headed ``after repair_design``, with its own
failing groups. Both figures are given below, before and after buffering.

``syn/constraint.sdc`` is the constraint file of the stock flow. It places
every input 40% of the cycle after the clock edge and requires every output
40% of the cycle before the next one, so a path from an input port to an
output port of a unit has 20% of the cycle. Before placement the reset has no
buffer tree, so ``syn/sta.tcl`` times data pins only and leaves the paths from
``rst_n`` to the layout flow. Clocks are ideal and wires have no load, so the
figures below are estimates that placement will move.

Every array over 4,096 bits sits behind ``bft_ram_1p`` or ``bft_ram_1r1w``.
For synthesis ``syn/asap7`` replaces both wrappers with versions that tile
the fakeram macros (one-port 256x256, 64x256, 2048x39, 256x34 and 128x64, and
the two-port register files 128x64 and 64x64). Smaller arrays stay in flops.
``bft_fifo`` switches to a RAM FIFO (``bft_fifo_ram``) when its array passes
4,096 bits, because the flow refuses such an array in flops.

Results
-------

Unit runs on the RTL of this tree
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units changed for timing were each synthesized alone. The "earlier" and
"before the fixes" columns are worst slacks of ``make synth SYNTH_TOP=<unit>``
without buffering, the second on the RTL before the MSHR copy of
``bft_mapc``, the registered pad reasons of ``bft_alloc_pad`` and the
registered read address of ``bft_cfg_unmap`` (see Fixes). The last two
columns are one run of ``make synth SYNTH_TOP=<unit> STA_REPAIR=1`` on the RTL
with those fixes, before and after ``repair_design``.

.. list-table::
   :header-rows: 1

   * - unit
     - earlier (ps)
     - before the fixes (ps)
     - with the fixes, before buffering (ps)
     - after buffering (ps)
     - worst path with the fixes
   * - bft_mapc
     - -930
     - -151.5 (190,626 cells, 121,957 um2, 867 failing endpoints)
     - -66.8 (191,602 cells, 122,056 um2, 4 failing endpoints)
     - -138.2 (219,207 cells, 4 failing endpoints)
     - the client readies (``jrnl_map_ready``, ``wbuf_map_ready``,
       ``host_map_ready``, ``gc_map_ready``), input-to-output paths from the
       client valids through the six-way arbiter. Every register path meets
       timing, the MSHR block at +213.8 ps and the way stages at +322.8 ps
   * - bft_alloc
     - -633.8
     - -794.2 (1,207 failing endpoints)
     - -233.2 (120,379 cells, 46,332 um2, 467 failing endpoints)
     - -442.2 (136,281 cells, 1,009 failing endpoints)
     - the ``reg_geom_pages`` input into the stream context registers of
       ``bft_alloc_ctx`` (``osb_phase_reg``, ``osb_left_reg``), then the
       first placement stage (``p1_sum_short_reg``, -98.0 ps).
       ``bft_alloc_pad`` meets timing at +85.5 ps
   * - bft_cfg
     - +68
     - -187.4 (128 failing endpoints)
     - +27.6 (123,011 cells, 45,276 um2, no failing endpoint)
     - -18.6 (141,487 cells, 28 failing endpoints)
     - ``mapc_fatal`` input to the ``cld_ready`` output. After buffering,
       the ``xlat_ns`` input into the translation addresses of the bank 1
       extent RAMs (``u_ext_first_b1``, ``u_ext_last_b1``). The unmap
       sequencer has +553.3 ps
   * - bft_jrnl
     - -432.3
     - -320.2 (50 failing endpoints)
     - not run
     - not run
     - before the fixes, input-to-output paths from CKPT_BASE through the
       REPLAY walk's address adders, which have 20% of the cycle
   * - bft_sbt
     - -158.9
     - -199.5
     - not run
     - not run
     - before the fixes, ``take_ready``, an input-to-output path through the
       three pool floor compares. The table RAM address comes from a
       register (+443 ps)
   * - bft_wbuf
     - -2,150.8
     - +102.1 (48,645 cells, 94,137 um2, 320 macros)
     - not run
     - not run
     - before the fixes, an input-to-output path, ``mres_client`` to
       ``tdrop_ready``
   * - bft_gc
     - -346.2
     - +113.5 (53,945 cells, 17,638 um2, 38 macros)
     - not run
     - not run
     - before the fixes, the geometry page count into the scan beat-buffer
       count

In all three runs the worst slack got worse after buffering. The repair
builds buffer trees for fanout and slew but does not repair timing, and
without placement it has no wire lengths, so its buffers add delay on these
paths. ``bft_cmd_in`` was not synthesized again after its change.

The ``bft_alloc`` figures above predate the summary rewrite, the parked
groups of the walker and the retired dies of the map/journal superblock. On
the RTL with those changes, ``make synth SYNTH_TOP=bft_alloc`` without
buffering gave the first row below, and the geometry registers and the
placement changes (see Fixes) gave the second.

.. list-table::
   :header-rows: 1

   * - bft_alloc RTL
     - cells
     - failing endpoints
     - worst slack (ps)
     - worst path
   * - before the geometry registers
     - 144,699
     - 1,568
     - -1,333.8
     - the walker's group select into the read address of the unit RAM,
       whose last gate drives 65 macro pins without a buffer (2,065 ps for
       that gate). The placement paths from ``reg_geom_pages`` into
       ``bft_alloc_ctx`` and the first placement stage follow at -866.5 ps
   * - with the geometry registers and the placement changes
     - 143,546
     - 1
     - -69.9
     - ``retired_mask`` input to the ``open_clear`` output (20% of the
       cycle). Every register path meets the clock, the worst at +40.6 ps
       into the write data of the unit RAM

Runs before this tree
~~~~~~~~~~~~~~~~~~~~~

Each unit top alone, at full size:

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - macros
     - area (um2)
     - worst slack (ps)
     - make target
   * - bft_cmd_in
     - 108,393
     - 96 fakeregfile_128x64
     - 40,694
     - +59
     - ``make synth SYNTH_TOP=bft_cmd_in``
   * - bft_cfg
     - 119,867
     - 112 fakeregfile_128x64
     - 44,604
     - +68
     - ``make synth SYNTH_TOP=bft_cfg``
   * - bft_mapc
     - 185,498
     - 51 (32 fakeram7_256x256, 4 fakeram7_64x256, 3 fakeregfile_128x64, 12 fakeregfile_64x64)
     - 121,297
     - -930
     - ``make synth SYNTH_TOP=bft_mapc``
   * - bft_sched
     - 174,570
     - 16 fakeregfile_128x64
     - 26,526
     - +207
     - ``make synth SYNTH_TOP=bft_sched``
   * - bft_trim
     - 25,959
     - 0
     - 3,700
     - +474
     - ``make synth SYNTH_TOP=bft_trim``
   * - bft_csr
     - 24,687
     - 0
     - 3,466
     - +276
     - ``make synth SYNTH_TOP=bft_csr``
   * - bft_ddr_arb
     - 2,772
     - 0
     - 301
     - +39
     - ``make synth SYNTH_TOP=bft_ddr_arb``

No whole-design run has finished on the RTL of the unit runs above, neither
before nor after the MSHR, pad and unmap fixes. The whole design (``make
synth``) on the RTL before those unit runs had 1,136,289 cells and 786 macros
(716 fakeregfile_128x64, 16 fakeregfile_64x64, 44 fakeram7_256x256, 4
fakeram7_64x256, 4 fakeram7_256x34 and 2 fakeram7_2048x39) in 482,558 um2,
with a worst slack of -1,672 ps and 11,699 failing endpoints. The run took 51
minutes. Per unit instance (the areas come from the Yosys hierarchy report,
which gives three digits, and ``bft_ddr_arb`` is flattened into the top level
there; a slack is that of the worst path ending in the instance):

.. list-table::
   :header-rows: 1

   * - instance
     - cells
     - macros
     - area (um2)
     - worst slack (ps)
   * - u_alloc
     - 119,339
     - 110
     - 46,200
     - -397
   * - u_cfg
     - 118,261
     - 112
     - 44,500
     - -51
   * - u_cmd_in
     - 108,661
     - 96
     - 40,700
     - -101
   * - u_csr
     - 24,617
     - 0
     - 3,450
     - +428
   * - u_gc
     - 52,566
     - 38
     - 17,400
     - -66
   * - u_jrnl
     - 187,792
     - 15
     - 35,900
     - -81
   * - u_mapc
     - 185,971
     - 51
     - 121,000
     - -1,672
   * - u_sbt
     - 84,915
     - 28
     - 48,000
     - -109
   * - u_sched
     - 176,641
     - 16
     - 26,700
     - +222
   * - u_trim
     - 26,132
     - 0
     - 3,710
     - +329
   * - u_wbuf
     - 45,937
     - 320
     - 93,800
     - -1,477
   * - u_wl
     - 3,747
     - 0
     - 492
     - no failing endpoint listed

The worst path starts at ``free_slot_reg`` of ``bft_wbuf`` and ends in
``cur_row_reg`` of the ``bft_mapc`` AXI engine. Its logic takes about 1,300
ps, but one inverter in ``bft_wbuf`` drives 66 loads without a buffer and
alone takes 2,061 ps. Synthesis inserts no buffers, so such a net stays
unrepaired until the layout flow's design repair, and the same path did not
fail this way in the run before. The next failing groups are the
previous-value RAM addresses of ``bft_wbuf`` (-1,104 ps), the pending flags of
the ``bft_mapc`` tag block (-884 ps, its one-stage way compare), the MSHR
retry and valid flags of ``bft_mapc`` (-544 and -497 ps) and the group timers
of ``bft_alloc_pad`` (-397 ps). ``bft_sched``, ``bft_trim`` and ``bft_csr``
now meet the clock in the whole design.

The run before, on the RTL before the scheduler, trim and APB fixes and the
GC, journal and DIE_RETIRE changes of this tree, gave 1,117,407 cells, 786
macros, 479,858 um2 and a worst slack of -868 ps (``bft_wbuf``
previous-value RAM addresses), with 21,249 failing endpoints. The first run,
before the fixes listed under Fixes, gave -2,091 ps with 28,290 failing
endpoints.

The second attempt on the units that failed, each alone, before and after
the fixes below:

.. list-table::
   :header-rows: 1

   * - design
     - before (ps)
     - after (ps)
     - worst path after
     - make target
   * - bft_cfg
     - -1,955
     - +68
     - ``mapc_fatal`` input to the ``crep_ready`` output (no failing
       endpoint)
     - ``make synth SYNTH_TOP=bft_cfg``
   * - bft_mapc
     - -898
     - -930
     - way-compare operation register to the pending flags of the tag block
       (unchanged path, the readies now pass)
     - ``make synth SYNTH_TOP=bft_mapc``
   * - bft_sched
     - -633
     - +207
     - channel beat counter through the group-table arbiter to the
       ``gt_rd_group`` output; the worst register path ends in the die-queue
       admission registers (+271)
     - ``make synth SYNTH_TOP=bft_sched``
   * - bft_trim
     - +348
     - +474
     - row-buffer read pointer through the drain select to the buffer
       count; the worst input path, ``mres_client`` into the result
       register, has +620
     - ``make synth SYNTH_TOP=bft_trim``
   * - bft_csr
     - -104
     - +276
     - ``s_apb_psel`` input to the ``s_apb_pslverr`` output
     - ``make synth SYNTH_TOP=bft_csr``
   * - bft_cmd_in
     - +59
     - +69
     - only change: a die whose read waits on ``hrd`` is left out of the read
       dispatch choice; its failing path in the whole design started at
       ``host_map_ready``, which is fixed in ``bft_mapc``
     - ``make synth SYNTH_TOP=bft_cmd_in``

The "before" figures of ``bft_cfg`` and ``bft_mapc`` come from unit runs of
the committed RTL at the start of this attempt, and the ``bft_cmd_in`` figures
from the first attempt. The ``bft_sched``, ``bft_trim`` and ``bft_csr``
figures come from unit runs before and after the source slices, the result
register of ``bft_trim`` and the registered APB response. ``bft_sched`` gave
-599 ps in the first attempt and -633 ps on the same RTL in this one.
``bft_trim`` met the clock alone already. Its -442 ps in the whole design
came from inputs that arrive late from other units (the map-cache results and
the readies of ``tcnt``, ``tdrop`` and ``trim_map``), so the fix registers or
slices those inputs. In the whole design both units now meet the clock
(+329 ps and +428 ps). The ``bft_mapc`` run predates
one change in ``bft_mapc_data`` (a COPY row also waits for the result stage,
one more term in a stall whose unit had +103 ps), which was not synthesized
again. The ``bft_mapc`` worst path is
the same before and after, and the 32 ps between the two runs is the
synthesis result moving, not a change in that logic.

In the whole design a path is timed from the flop that launches it in the
neighbouring unit, not from a port at 40% of the cycle, so unit and top
figures differ.

Fixes
-----

**Flush filters in bft_cmd_in.** The first synthesis attempt stalled in the
Yosys memory pass on ``bft_cmd_tracker``. Its four flush filters were one
array of 4 x 4,096 bits, written one bit at a time by two ports and cleared a
whole row at once, which the memory pass cannot map and which would have
become 16,384 flops with eight 4,096-way read multiplexers. Each filter is now
its own 1,024-bit register, indexed by the 12-bit granule hash folded to 10
bits. A collision only makes a WRITE wait for a FLUSH that it did not need, so
the ordering rules are unchanged. The per-die list state of the read pool
(head, tail and count of 64 lists, written every cycle by any die) also moved
from arrays into one register set per die, so no array with 64 write ports is
left for the memory pass.

**Read dispatch in bft_cmd_in.** The worst path ran from ``hrd_space``
through the 64-way round-robin arbiter and the 64-way head multiplexer into
the read-pool RAM address (-296 ps). The die is now chosen in one cycle and
its list popped in the next, which adds one cycle from a NAND result to
``hrd``. Unit slack went to +59 ps.

**Round-robin arbiter.** ``bft_rr_arb`` found the lowest request and the next
mask with two carry chains. It now uses one log-depth prefix OR for both,
with the same grants.

**Extent RAM writes in bft_cfg.** The worst path of ``bft_cfg`` alone
(-1,955 ps, ``make synth SYNTH_TOP=bft_cfg``) ran from the group word of the
free-extent find through the lowest-bit pick into the write data of the six
extent RAMs, whose 96 macros hung on one gate (3,050 ps for that gate alone).
Extent writes now go through one register per bank and reach the RAMs a cycle
later. No reader needs an entry in the cycle after its write, because
translations only read lists that a commit has published and the walks never
read back what they have just written. The ownership check of the snapshot
loads (32 subtract-and-compare pairs) now reads bank 0 only, since loads run
with both banks in step, which takes 736 loads off the bank select. The
translation address of each bank is computed from that bank's own base, so
the bank select moves behind the RAM outputs and each address bit drives 16
macros instead of 32. The free-extent bitmap and its find moved into
``bft_cfg_extents`` and the completion slot into ``bft_cfg_cpl``. The unit
now meets the clock alone (+68 ps, no failing endpoint).

**Client slice in bft_mapc.** The client readies came out of the stall chain
of the whole pipeline (``host_map_ready`` -719 ps alone, 1,636 ps after the
clock edge in the whole design, where it was also the start of the worst
``bft_cmd_in`` path). Clients are now arbitrated into a two-entry slice
(``bft_skid``), so a ready depends only on the room flag of the slice and the
six-way client arbiter (+83 ps at the output), and the slice head enters the
pipeline under the old conditions. A request is accepted when it enters the
slice, and the slice is one queue, so acceptance order across clients is
kept. A request that finds the slice empty and the pipeline open bypasses it,
so the map-cache hit to NAND dispatch latency stays at 20 cycles (``make
measure-latency``).

**Source slices in bft_sched.** Every source port went through admission (a
64-way pick of the die's admission flag), the eight channel arbiters and the
die-queue update in one cycle, and each port ready was the arbiter grant. The
worst path ran from ``prg_die`` to the admission registers of the die queues
(-633 ps), and the readies missed the 20% left for a path from input to
output (``jop_ready`` -478 ps, ``hrd_ready`` -412 ps). Each source now enters a
two-entry slice, so its ready is a flop. The slice keeps the die as two
one-hots, so the admission pick is an AND-OR over eight dies per channel. The
channel winner is registered and written into the die queue a cycle later,
and a die that takes an enqueue is closed to all sources for that cycle,
since its admission flags do not count it yet. ``hrd_space`` is now a credit
of one read per die: each die queue keeps a slot and a read place for a host
read while one can still be admitted, the bit drops while a host read for the
die is in the slice or being written, and ``bft_cmd_in`` no longer offers a
die whose read waits on ``hrd``. An erase waits in its slice while a read for
the same die sits in another read slice, which keeps ordering rule 6. The
unit went to +207 ps with no failing endpoint. A host read takes two more
cycles to the die queue, and ``make measure-latency`` went from 20 to 22
cycles, with ``make measure-read`` unchanged at 1.15 cycles a command.

**Result register in bft_trim.** The longest input path of ``bft_trim`` ran
from the map-cache result (``mres_client``) through the take decode into the
per-range operation counts, about 690 ps of logic after the input. A row
result is now packed and registered in the cycle it is taken and counted in
the next, and the host command and completion handshakes of the namespace
fence are registered before the tag decode. The next longest ran from
``tdrop_ready`` and ``tcnt_ready`` through the drain select into the row
buffer pointers (about 570 ps) and from ``trim_map_ready`` through the issue
decision (about 500 ps), and these three outputs now leave through two-entry
slices. In the whole design these inputs come late from other units, so only
a flop and a few gates now sit behind them.

**APB response in bft_csr.** The read multiplexer ran from ``s_apb_paddr``
to ``s_apb_prdata`` and ``s_apb_pslverr`` (-104 ps), which the constraint
times as input to output. The read data and the error flag are now selected
in the setup phase and registered for the access phase, the LO read of a
counter latches its HI word in the same edge, and a configuration completion
is popped only if it was seen in the setup phase. ``pready`` stays high.

**MSHR copy in bft_mapc.** The select stage read the MSHR of a replay or an
event by index from the 32 MSHRs before its decision, and the worst path ran
from that read through the select commit and arbitration into the replay
engine registers (-151.5 ps). The select stage now reads a register copy of
its MSHR, loaded every cycle with the next state of the MSHR it will hold (see
bft_mapc and bft_ddr_arb, Compare and select). The MSHR block went to +213.8
ps and every register path of the unit now meets timing. The hit latency is
not changed by this, because a client hit never reads the copy (``make
measure-latency`` gives 23 cycles on this tree).

**Pad reasons in bft_alloc_pad.** The pad choice steers the cursor registers
of every stream, and its reasons came straight from the inputs
(``reg_group_timeout`` not zero, ``pace_stop`` with ``host_idle``,
``gc_pad``, ``mj_urgent``), which arrive late. The worst paths ran from
``reg_group_timeout`` through the group timer load into the cursors
(-794.2 ps). The reasons are now registered, and whether ``go`` started a
group and the flush clear of a completed group are decided a cycle later from
registered ``go``, ``go_osb`` and ``started``. A pad can therefore start one
cycle later than before, which only delays a partial group. The pad block
went to +85.5 ps.

**Geometry and unit pick in bft_alloc.** The geometry inputs started
arithmetic chains into the unit pick and the context registers (the last
page compares, the positions a failed block removes, the die and plane
limits of the opener). ``bft_alloc_geom`` now registers the inputs and a cycle
later every value derived from them, and nothing else in the allocator reads
a geometry input.

The unit pick and the registers behind it were shortened as well. What the
pick needs from a context (last page, superblock full, short and first
summary unit, the positions left with and without a unit) is computed for all
eight contexts ahead of it and only selected. The map/journal context takes
the retired mask through a register, and its readiness leaves out the
opener's commit, which only ever reaches a context that is not open. The
map/journal group fields (position count, first position, urgency) are kept
once instead of per context, which takes 38 bits off the pick's
multiplexers, and summary bookkeeping is steered by the summary pick, which
settles earlier. The cursor of the picked context is an AND-OR over a
one-hot pick instead of eight-way multiplexers steered by ``sel_osb``, whose
select bits drove several hundred loads through chains of buffers. The host
counts of ``bft_alloc_room`` select results that
are ready before the pick, and the trackers compare against ``wcnt_flips``
taken into a register, so a close can come one cycle later. The walker's
group is taken into a flop when a walk starts, so the unit RAM read address
comes from flops. The unit went from -1,333.8 ps with 1,568 failing endpoints
to -69.9 ps with one, an input-to-output path (see Failing paths).

**Unmap read address in bft_cfg_unmap.** The unmap sequencer added the
extent base of its namespace, read live through the 64-way select of the
namespace table, to its cursor and drove the sum straight onto the read
address of the extent snapshot copies, whose last gate drove 32 macro pins
without a buffer (-187.4 ps). The sum now goes into a register every cycle.
The base can change under a running unmap, because a compaction moves the
list, so the sequencer asks for the read only when the registered address
was computed in a cycle in which neither the namespace table nor the bank
changed (a commit flip, an entry build, a bank copy or a format). Each piece
takes one cycle more. The unit went to +27.6 ps with no failing endpoint.

Failing paths
-------------

The figures below are from the unit runs named in the tables above and are
known issues. ``bft_sched``, ``bft_trim`` and ``bft_csr`` alone have no
failing path left, and neither has ``bft_cfg`` before buffering. After
buffering, ``bft_cfg`` misses by up to 18.6 ps on the ``xlat_ns`` input into
the translation addresses of its bank 1 extent RAMs, a path from an input
port that starts at a flop of ``bft_cmd_in`` in the whole design.

In ``bft_mapc`` only the four client readies fail (-66.8 ps before
buffering). A ready is the grant of the six-way round-robin arbiter ANDed
with the room flag of the client slice, and the grant follows the other
clients' valids, so the path runs from an input port to an output port and
has 20% of the cycle. The grant also selects the 126-bit request into the
slice, and the buffer tree of that select takes about half of the delay. In
the whole design the valids come from the clients' registers, so the
microarchitecture document lists the readies as an exception to registered
outputs.

In ``bft_alloc`` the only failing path runs from the ``retired_mask`` input
through the 64-bit compare with the mask last seen to the ``open_clear``
output (-69.9 ps). The output must be low in the cycle of a change, so the
compare stays. In the whole design the mask comes from a flop of
``bft_cfg``, and a flag from ``bft_cfg`` that the mask changes in the next
cycle would take the compare off the path.

In the whole design the worst path of ``bft_cmd_in`` (-486 ps) started at
``host_map_ready``. The rest of that path (the finish broadcast of
``bft_cmd_issue`` into the wait flags) took about 580 ps. In the whole design
run listed above ``bft_cmd_in`` is at -101 ps, and alone at +69 ps after the
read dispatch change. The failing paths of the other units are listed, worst
first, in the summary that ``make synth`` prints.

Layout
------

``make pnr`` runs the stock OpenROAD flow on ASAP7 through routing and the
final report, with the same ``syn/config.mk`` and ``syn/constraint.sdc`` as
synthesis. The whole design has about 1.1 million cells, and about 30,000
cells route in an hour on our build machines, so we lay it out unit by unit.
``PNR_DESIGNS`` lists the units as ``design:utilization`` pairs (default
``bft_ddr_arb:4``). Each unit is flattened in synthesis and runs on
``PNR_JOBS`` threads (default 2), and ``PNR_PARALLEL`` layouts run side by
side. Everything goes to ``$(BUILD)/pnr/<design>``.

A unit with wide buses and little logic is limited by its pins, so its core
is sized for them. ``bft_ddr_arb`` has 3,300 port bits and about 400 um2 of
cells, and it is placed at 4% utilization. The other units use the default of
40%.

The SDC gives every input and output port except ``clk`` a maximum delay of
40% and a minimum delay of 5% of the cycle. The minimum delays model the hold
margin of the flops in the neighbouring units. ``rst_n`` is timed as a data
input with the same delays, because the reset is synchronous.

Pass criteria
~~~~~~~~~~~~~

``syn/pnr_check.py`` reads the flow's results and passes a unit only if all
of the following hold:

* the detailed router reports no DRC violation (``5_2_route.json``),
* every signal net with two or more pins has a wire in the final database
  (``syn/pnr_nets.tcl``),
* OpenSTA on the final netlist with its extracted parasitics
  (``syn/pnr_sta.tcl``) finds no negative setup or hold slack at the slow
  corner (WC, SS libraries) or at the fast corner (BC, FF libraries).

The fakeram macros have one timing view, which is used at both corners. A
missing metrics file, count or slack fails the unit, as does a flow that
stops.

Gate-level checks
~~~~~~~~~~~~~~~~~

Two checks run on the final netlist (``6_final.v``) that ``make pnr`` left in
the same ``BUILD``. ``GATE_DESIGNS`` names the units (default
``bft_ddr_arb``).

.. list-table::
   :header-rows: 1

   * - target
     - simulator
     - what it checks
   * - ``make gate``
     - Verilator
     - the top-level harness with the unit's netlist in place of its RTL
       passes ``write_read`` (``GATE_TEST``)
   * - ``make reset-x``
     - Icarus
     - every flop starts at X, the inputs are held at zero with ``rst_n`` low
       for 4 cycles, and every control output (valid, ready, last, error and
       interrupt flags, found by name) is 0 or 1 in each of the 16 cycles
       after reset

In ``make gate`` the checkers bound inside the unit are left out, because the
netlist keeps none of the nets they look at. Every other checker stays on.
``make reset-x`` also counts the data outputs that still hold X bits, but
they do not fail it, because a data output is undefined while its valid is
low.

Both use cell models that ``dv/gate/asap7_cells.py`` writes from the
Liberty functions of the cells that the netlist uses. Verilator does not take
the UDP tables of the PDK's own flop models, so we generate ours.

Results
~~~~~~~

.. list-table::
   :header-rows: 1

   * - design
     - cells
     - area (um2)
     - setup / hold at WC (ps)
     - setup / hold at BC (ps)
     - result
     - make target
   * - bft_ddr_arb
     - 4,857
     - 413
     - +22.9 / +24.9
     - +194.1 / +44.1
     - pass, every net routed, no DRC violation
     - ``make pnr``
   * - bft_csr
     - 27,996 after clock tree synthesis
     - 3,819
     - +176.1 / +0.006 after clock tree synthesis
     - not reached
     - not finished, stopped in global routing after 101 minutes
     - ``make pnr PNR_DESIGNS=bft_csr:40``

The ``bft_csr`` figures are the flow's estimates after clock tree synthesis,
with placement parasitics and at the slow corner only, so they are not a
pass. Its synthesized netlist has 25,313 cells in 3,555 um2, and the hold
repair added 1,326 buffers. ``bft_trim`` and the other units have not been
laid out.

.. list-table::
   :header-rows: 1

   * - check
     - netlist
     - result
     - make target
   * - ``write_read`` at the top level
     - ``bft_ddr_arb`` after routing
     - pass, 191,944 cycles, audit clean
     - ``make gate``
   * - exit from reset from X
     - ``bft_ddr_arb`` after routing
     - pass, 38 control outputs known in every cycle, 6 of 16 data outputs
       still X
     - ``make reset-x``
   * - ``write_read`` at the top level
     - ``bft_ddr_arb`` after synthesis
     - pass, 191,944 cycles, audit clean
     - ``make gate GATE_STAGE=synth``
   * - exit from reset from X
     - ``bft_ddr_arb`` after synthesis
     - pass, 38 control outputs known in every cycle, 6 of 16 data outputs
       still X
     - ``make reset-x GATE_STAGE=synth``
