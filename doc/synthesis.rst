Synthesis
=========

The design is synthesized for ASAP7 with the OpenROAD flow scripts and timed
with OpenSTA at 575 MHz (1,739 ps) at the slow corner. ``make synth`` builds
``bft_top`` bottom-up from its units and times the whole design in one run.
``make synth SYNTH_TOP=<unit top>`` synthesizes and times any unit alone at
full size. Layout (``make pnr``) is a separate step, described under Layout
below.

How it runs
-----------

A whole-design run of the flow puts over a million cells into one Yosys
process, which spent hours in technology mapping on our build machine. We
therefore synthesize each unit on its own and join the netlists for timing.
``syn/bottomup.py`` takes the unit instances of ``rtl/top/bft_top.v`` and the
parameter values that each instance gets, and runs the flow's Yosys synthesis
on every unit top with ``syn/config.mk`` (slang front end,
``SYNTH_ARGS = -noabc``, the fakeram wrappers of ``syn/asap7``) and the
flow's hierarchical synthesis. Slang names every submodule after its instance
path, which begins with the unit's name, so the unit netlists join without a
clash of module names. We keep the hierarchy inside a unit because a
flattened unit is mapped in one ABC run: flattened runs of the four largest
units were stopped after 20 minutes in technology mapping, on RTL that maps
in 20 to 29 minutes in all with its modules kept. The top level's own logic is synthesized with every unit as a black box
(``SYNTH_BLACKBOXES``), which gives a netlist of ``bft_top`` with its unit
instances and a few gates. The glue and the unit netlists are then written
into one netlist (``bft_top_stitched.v``), and OpenSTA links it with the
standard-cell and fakeram Liberty models and times every path of the design,
including those that leave one unit and end in another. Each unit netlist is
also timed alone with the port delays of ``syn/constraint.sdc``.

The units run side by side, longest first, each Yosys process on one core.
The make variables are:

.. list-table::
   :header-rows: 1

   * - variable
     - default
     - meaning
   * - ``SYNTH_TOP``
     - ``bft_top``
     - the design; a unit top runs alone through ``syn/run_synth.sh``
   * - ``SYNTH_JOBS``
     - 2
     - syntheses and timing runs at once, one core each
   * - ``SYNTH_FLOW``
     - ``bottomup``
     - ``whole`` takes ``bft_top`` through the flow in one run, as before

A synthesis does not start while less than 3 GB of memory is free on the
machine. The largest unit (``bft_sbt``) needed 1.2 GB, and the whole-design timing
run 3.7 GB.

Every unit netlist is kept in ``$(BUILD)/syn/cache/<unit>/<key>``. The key is
a hash of the unit's own files, the files of every module below it and the
headers they include, ``syn/config.mk``, the parameter values and the Yosys
version. A run whose key is already there reuses the netlist, so after a
change in one unit only that unit is synthesized again, and the glue (keyed
on ``bft_top.v`` and its headers) likewise. The timing runs are redone when
``syn/sta.tcl`` or ``syn/constraint.sdc`` change. Everything else goes to
``$(BUILD)/syn/bft_top``.

``syn/report.py`` reads the run's records and prints the summary, which is
also written to ``summary.txt``:

.. list-table::
   :header-rows: 1

   * - line
     - contents
   * - ``synth bft_top``
     - cells, macros and area of the whole design, worst slack, total
       negative slack and failing endpoints
   * - ``run``
     - wall time of the run, of the glue synthesis and of the whole-design
       timing, with its peak memory
   * - ``cold run estimate``
     - the wall time of a run without cached netlists on 2, 4 and 8 slots,
       scheduled from the recorded unit times
   * - ``unit``
     - per unit: cells, macros, area, worst slack, total negative slack and
       failing endpoints of the unit alone, its synthesis wall time and peak
       memory, and whether the netlist was reused
   * - ``in the design``
     - per unit: the worst slack of the paths that end in it
   * - ``path 1`` to ``path 10``
     - the ten worst endpoints, each with the unit and pin its path starts
       and ends at and the units it passes through
   * - ``cross``
     - failing paths whose start and end lie in different units, grouped by
       the pair of units, with the worst start and end pins of each group
   * - ``fails``
     - the failing endpoint groups, as in a unit run

Every failing path that crosses units, one line per failing endpoint with its
worst path, goes to ``cross_unit.txt``. The run fails when a tool is missing,
when Yosys or OpenSTA fails, when a unit's instance is missing from the glue
or a unit module is missing from the netlist (OpenSTA would link it as an
empty black box), when a report section is missing, when a report line does
not parse and when the count of failing endpoints differs from the list of
their paths.

To try the linking on a few units, ``python3 syn/bottomup.py --units
bft_ddr_arb,bft_trim,bft_wl,bft_csr`` stitches only the named units into the
glue and writes to ``$(BUILD)/syn/bft_top_partial``. OpenSTA links the
other units as empty black boxes there, so its figures are not those of the
design.

A unit alone (``SYNTH_TOP=<unit>``) and ``SYNTH_FLOW=whole`` run through
``syn/run_synth.sh``, which calls the flow's ``synth`` target with
hierarchical synthesis, then OpenSTA with ``syn/sta.tcl``, then
``syn/report.py``, which prints one line of cells, macros, area and slack and
the failing endpoint groups, and fails in the same cases. Everything goes to
``$(BUILD)/syn/<design>``. The include directories are taken from the
``+incdir+`` lines of ``rtl/bft.f``, so a unit that includes another unit's
header builds the same way in synthesis as in simulation.

In a unit run, ``STA_REPAIR=1`` runs the timing step in OpenROAD instead.
After the first report it runs the flow's design repair on the unplaced
netlist (``repair_design -pre_placement``), which buffers high-fanout nets by
drive alone because there are no wire lengths yet, and times the netlist
again. The summary then has a second line, headed ``after repair_design``,
with its own failing groups. Both figures are given below, before and after
buffering. The bottom-up run does not repair.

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

Whole design, bottom-up
~~~~~~~~~~~~~~~~~~~~~~~

The figures below are ``make synth SYNTH_JOBS=2`` on the RTL of this tree.
The run reused the cached netlists of every unit whose files had not changed
since an earlier run on this machine. Each unit is timed alone with the port delays of the
constraint file. The synthesis time of a reused unit is that of the run that
made its netlist, which was on a shared machine with a load average of 9 to
22 on eight cores, so a process often had half a core or less. The CPU time
is given in parentheses.

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - macros
     - area (um2)
     - worst slack alone (ps)
     - failing endpoints alone
     - synthesis, wall (CPU) (min)
     - peak memory (MB)
   * - bft_cmd_in
     - 109,522
     - 96
     - 40,775
     - +23.7
     - 0
     - 16.4 (6.5)
     - 514
   * - bft_cfg
     - 124,567
     - 112
     - 45,474
     - +170.4
     - 0
     - 22.0 (10.8)
     - 603
   * - bft_mapc
     - 193,212
     - 51
     - 122,328
     - +136.6
     - 0
     - 23.0 (11.2)
     - 562
   * - bft_wbuf
     - 48,785
     - 320
     - 94,167
     - +83.2
     - 0
     - 4.0 (2.1)
     - 199
   * - bft_alloc
     - 145,977
     - 110
     - 49,724
     - -69.9
     - 1
     - 7.6 (7.1)
     - 477
   * - bft_sbt
     - 140,674
     - 28
     - 54,672
     - +41.1
     - 0
     - 24.5 (24.3)
     - 1,202
   * - bft_sched
     - 236,439
     - 16
     - 34,456
     - +97.6
     - 0
     - 16.7 (14.6)
     - 857
   * - bft_jrnl
     - 230,769
     - 19
     - 43,326
     - +62.1
     - 0
     - 12.4 (12.1)
     - 898
   * - bft_trim
     - 25,959
     - 0
     - 3,700
     - +474.4
     - 0
     - 2.6 (1.6)
     - 194
   * - bft_gc
     - 54,558
     - 38
     - 17,754
     - +84.8
     - 0
     - 3.0 (2.5)
     - 212
   * - bft_wl
     - 3,741
     - 0
     - 493
     - +475.5
     - 0
     - 0.6 (0.5)
     - 171
   * - bft_csr
     - 25,363
     - 0
     - 3,578
     - +274.0
     - 0
     - 4.6 (2.4)
     - 227
   * - bft_ddr_arb
     - 2,769
     - 0
     - 301
     - +81.5
     - 0
     - 0.4 (0.4)
     - 171

This run took 6.0 minutes. It synthesized ``bft_gc`` again and reused every
other netlist from earlier runs on this machine, which were made while other
work loaded it. The glue took 0.5 minutes and the whole-design timing 2.7
minutes in 3.9 GB. From the recorded CPU times the report estimates a run
without cached netlists at 52 minutes on two cores and 27 minutes on four or
eight, where ``bft_sbt`` alone sets the time. After a change in one unit,
only that unit is synthesized again.

The whole design (``make synth``):

.. list-table::
   :header-rows: 1

   * - cells
     - macros
     - area (um2)
     - worst slack (ps)
     - total negative slack (ps)
     - failing endpoints
   * - 1,342,337
     - 790
     - 510,748
     - +40.4
     - 0.0
     - 0

The glue is two gates. Per unit in the whole design, where a path is timed
from the flop that launches it:

.. list-table::
   :header-rows: 1

   * - unit
     - worst slack of paths ending in it (ps)
     - failing endpoints
   * - bft_jrnl
     - +40.4
     - 0
   * - bft_alloc
     - +46.8
     - 0
   * - bft_sched
     - +97.6
     - 0
   * - bft_wbuf
     - +117.6
     - 0
   * - bft_sbt
     - +124.6
     - 0
   * - bft_mapc
     - +136.6
     - 0
   * - bft_cfg
     - +170.4
     - 0
   * - bft_gc
     - +257.6
     - 0
   * - bft_cmd_in
     - +330.9
     - 0
   * - bft_trim
     - +364.0
     - 0
   * - bft_csr
     - +505.1
     - 0
   * - bft_wl, bft_ddr_arb
     - above the 50,000 worst endpoints
     - 0

Every endpoint meets the clock. The worst path runs inside ``bft_jrnl``,
from the closed-unit pointer of ``bft_jrnl_units`` through ``bft_mapc`` back
to the dirty-page count of the checkpoint (+40.4 ps), and the next is the
unit-table write of ``bft_alloc_place`` (+46.8 ps). The group-table read
address leaves a register of ``bft_sched``, because it drives the 32 macros
of the table and Yosys buffers within a module but not a net that leaves it,
so the reference comes back two cycles after the channel's grant. The
unit-alone miss of ``bft_alloc`` (-69.9 ps, ``retired_mask`` to
``open_clear``) is an input-to-output path that the whole design starts at
flops, and there it meets the clock. The map/journal position counter of
``bft_alloc_mj`` keeps the next two positions in registers, because the
placement decision settles late in the cycle and may only select between
them.

The same flow on the RTL before the unit fixes of this tree (the mapc
client readies, the allocator's geometry registers and walker, the
registered room flags of the pool and the CKPT_BASE sums of the REPLAY walk)
gave 1,271,353 cells, -1,333.8 ps and 4,478 failing endpoints, 3,162 of them
on paths through two or more units. Most of those ran from the REPLAY walk
through the six-way client arbiter of ``bft_mapc`` to the readies of the
other clients in the same cycle, which the client input registers removed.

Unit runs of the timing fixes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The units changed for timing were each synthesized alone. The "earlier" and
"before the fixes" columns are worst slacks of ``make synth SYNTH_TOP=<unit>``
without buffering, the second on the RTL before the MSHR copy of
``bft_mapc``, the registered pad reasons of ``bft_alloc_pad``, the
registered read address of ``bft_cfg_unmap`` and the registered CKPT_BASE
sums of the REPLAY walk (see Fixes). The last two columns are one run of
``make synth SYNTH_TOP=<unit> STA_REPAIR=1`` on the RTL with those fixes,
before and after ``repair_design``, except for ``bft_jrnl`` and ``bft_gc``,
which were run without ``STA_REPAIR``. For ``bft_mapc`` the
"before buffering" column is a plain ``make synth SYNTH_TOP=bft_mapc`` run
with the client input registers (see Fixes). ``bft_cfg`` was fixed
again later, for its registered translation indexes and load ready. Its
"earlier" column is the run described above, its "before the fixes" column
is ``make synth SYNTH_TOP=bft_cfg`` on the RTL before that second fix, and
its last two columns are ``make synth SYNTH_TOP=bft_cfg`` on the fixed RTL
and the ``STA_REPAIR=1`` timing step run on that netlist.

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
     - +136.6 (193,212 cells, 122,328 um2, no failing endpoint), with the
       client input registers
     - not run with the client input registers
     - ``park_count_reg`` of the line engine to the bank enables of the data
       array macros. The client readies have +689.0 ps and the client
       arbitration into the tag read stage +408.1 ps. With the earlier
       client slice the unit was at -66.8 ps (-138.2 ps after buffering) on
       four client readies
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
     - +27.6 (123,011 cells, 45,276 um2), -18.6 after buffering
     - +21.6 (123,950 cells, 45,402 um2, no failing endpoint)
     - +17.1 (125,949 cells, 45,462 um2, no failing endpoint)
     - +135.5 (144,609 cells, no failing endpoint)
     - the operation state through the walk's read index into the
       control-side extent copy (``u_ext_snap_b0``), whose last gate drives
       32 macro pins without a buffer. After buffering, the
       ``jrnl_durable_count`` input into the walk registers. The translation
       indexes have +259.6 ps, ``cld_ready`` +493.1 ps and ``crep_ready``
       +623.6 ps
   * - bft_jrnl
     - -432.3
     - -258.6 (225,191 cells, 42,535 um2, 52 failing endpoints)
     - +62.1 (226,356 cells, 42,671 um2, no failing endpoint), without
       ``STA_REPAIR``
     - not run
     - ``srec_valid`` input into the mark count of ``bft_jrnl_ckpt_dirty``.
       Before the fixes, input-to-output paths from CKPT_BASE through the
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
     - +109.7 (54,382 cells, 17,714 um2, 38 macros, no failing endpoint)
       with the shared placement walk, without ``STA_REPAIR``
     - not run
     - the geometry page count into the scan beat-buffer count, as before
       the fixes

In all three runs with buffering (``bft_mapc`` with the client slice,
``bft_alloc`` and ``bft_cfg``) the worst slack got worse after buffering. The repair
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

Before the bottom-up flow no whole-design run had finished on the RTL of the
unit runs above. The whole design (``make synth``, then one flow run) on the
RTL before those unit runs had 1,136,289 cells and 786 macros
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

**Client input registers in bft_mapc.** With the client slice, a ready was
the grant of the six-way round-robin arbiter ANDed with the room flag of the
slice, so it followed the other clients' valids. That path ran from an input
port to an output port, which has 20% of the cycle, and four readies missed
it (-66.8 ps). Each client port now has a one-entry input register, and its
ready is that register's empty flag, so the readies are register outputs
(+689.0 ps). Held requests enter the pipeline oldest first through a small
age matrix, and requests accepted in the same cycle go in client order, so
acceptance order across clients is kept. A request that arrives while
nothing is held bypasses the registers, so ``make measure-latency`` still
gives 23 cycles.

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

**CKPT_BASE sums in the REPLAY walk.** The NAND staging handle and the DDR
read address of ``bft_jrnl_rpl_walk`` were CKPT_BASE plus the issue or head
slot, an add from an input port to an output port (-258.6 ps at
``m_ddr_ar_addr``, -255.7 ps at ``jop_ref``). Both pages are now registers
that load CKPT_BASE at the start of the walk and take the base plus the next
slot when the slot moves, so they change in the same cycle as before. The
directory page of ``bft_jrnl_rpl_load`` is registered from the registered
base and the extent, and the index pages come from the base sums that were
already registered. CKPT_BASE changes only while REPLAY is idle. The root
check word of ``bft_jrnl_ckpt_root`` took the round and the first record
through 32-bit decrements in front of its CRC (-3.8 ps). Both are now
registered in ``bft_jrnl_ckpt`` when a round starts. The unit then met the
clock at +62.1 ps.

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

**Translation indexes and load ready in bft_cfg.** Two paths were left from
the unmap fix. The ``xlat_ns`` input selected the extent base of its
namespace and added the extent number of each end, and the sums drove the
read addresses of the four translation RAMs, 16 macros each (-18.6 ps after
buffering). The sums now go into registers in the cycle of the request and
the RAMs are read in the next cycle, with the extents going out from the RAM
outputs through the bank select instead of a result register. The answer
still comes two cycles after the request, so the hit-to-dispatch latency is
unchanged. The ``cld_ready`` output followed ``mapc_fatal``, ``cld_valid``,
``crep_valid`` and ``rpl_done_valid`` through the rest and release terms of
the operation state machine (+27.6 ps with 20% of the cycle). It now comes
from registered state only, and loads and replayed records take turns
through a register, which costs one cycle on the first load of a run and on
the first record after loads. ``crep_ready`` no longer follows
``rpl_done_valid`` either. The unit went to +17.1 ps before buffering and
+135.5 ps after. The worst path before buffering is now the walk's read
index into the control-side copies, which lost about 90 ps to the synthesis
result moving: the same fix without the ``crep_ready`` change gave +108.7 ps
there, and the buffering recovers it.

Failing paths
-------------

The figures below are from the unit runs named in the tables above and are
known issues. ``bft_sched``, ``bft_trim``, ``bft_csr``, ``bft_mapc`` and
``bft_cfg`` alone have no failing path left, ``bft_cfg`` also none after
buffering.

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
40% of the cycle. An input is assumed to change no earlier than 5% of the
cycle after the edge (minimum input delay +5%), and an output must hold for
the same time at the neighbouring unit, so its minimum output delay is -5%.
An output therefore must not change until 87 ps after the edge, so the flow
adds hold buffers where a flop drives an output directly, and a feed-through
from an input to an output meets hold with no margin. ``rst_n`` is timed as a data input with the input delays, because
the reset is synchronous.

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
     - +22.9 / +0.0
     - +194.1 / +0.0
     - pass, every net routed, no DRC violation, 20 minutes on 2 threads
     - ``make pnr``
   * - bft_csr
     - 28,546
     - 3,859
     - +147.0 / +41.9
     - +254.1 / +42.2
     - pass, every net routed, no DRC violation, 47 minutes on 3 threads
     - ``make pnr PNR_DESIGNS=bft_csr:40 PNR_JOBS=3``

Both layouts were made again from the netlists of this tree, which are the
same as before in cells, area and slack, and gave the figures above. The
run times are those of a quiet machine. Here, with other work loading it,
they took 80 and 106 minutes. The gate-level checks below ran on the routed
netlists inside the top-level RTL of this tree.

The worst hold endpoint of ``bft_ddr_arb`` is a read-data bit that passes
from its input port to an output port through wire only, so its arrival
equals the 87 ps that the output needs at both corners. ``bft_trim`` and the
other units have not been laid out.

.. list-table::
   :header-rows: 1

   * - check
     - netlist
     - result
     - make target
   * - ``write_read`` at the top level
     - ``bft_ddr_arb`` after routing
     - pass, 191,104 cycles, audit clean
     - ``make gate``
   * - exit from reset from X
     - ``bft_ddr_arb`` after routing
     - pass, 38 control outputs known in every cycle, 6 of 16 data outputs
       still X
     - ``make reset-x``
   * - ``write_read`` at the top level
     - ``bft_csr`` after routing
     - pass, 191,104 cycles, audit clean
     - ``make gate GATE_DESIGNS=bft_csr``
   * - exit from reset from X
     - ``bft_csr`` after routing
     - pass, 9 control outputs known in every cycle, no data output X
     - ``make reset-x GATE_DESIGNS=bft_csr``

The netlists after synthesis were not checked again for this tree.
