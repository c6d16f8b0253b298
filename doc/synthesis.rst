Synthesis
=========

The design is synthesized for ASAP7 with the OpenROAD flow scripts and timed
with OpenSTA at 575 MHz (1,739 ps) at the slow corner. ``make synth`` runs the
flow's Yosys synthesis on ``bft_top`` and ``make synth SYNTH_TOP=<unit top>``
on any unit alone at full size. Layout (``make pnr``) is a separate step and is
not covered here.

How it runs
-----------

``syn/run_synth.sh`` calls the flow's ``synth`` target with ``syn/config.mk``
(slang front end, ``SYNTH_ARGS = -noabc``, hierarchical synthesis), then
OpenSTA with ``syn/sta.tcl`` on the netlist, then ``syn/report.py``, which
prints one line of cells, macros, area and slack and the failing endpoint
groups. The run fails when a tool is missing, when Yosys or OpenSTA fails, when
a report section is missing and when a report line does not parse. Everything
goes to ``$(BUILD)/syn/<design>``.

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
   * - bft_sched
     - 168,383
     - 16 fakeregfile_128x64
     - 25,532
     - -599
     - ``make synth SYNTH_TOP=bft_sched``
   * - bft_ddr_arb
     - 2,772
     - 0
     - 301
     - +39
     - ``make synth SYNTH_TOP=bft_ddr_arb``

The whole design (``make synth``) has 757,888 cells and 651 macros (602
fakeregfile_128x64, 7 fakeregfile_64x64, 36 fakeram7_256x256, 4
fakeram7_64x256 and 2 fakeram7_2048x39) in 378,084 um2, with a worst slack of
-2,396 ps and 24,887 failing endpoints. Per unit instance, from the same run
(the areas come from the Yosys hierarchy report, which gives three digits, and
``bft_ddr_arb`` is flattened into the top level there):

.. list-table::
   :header-rows: 1

   * - instance
     - cells
     - macros
     - area (um2)
     - worst slack (ps)
   * - u_cmd_in
     - 108,291
     - 96
     - 40,700
     - -486
   * - u_sched
     - 167,428
     - 16
     - 25,400
     - -463
   * - u_mapc
     - 165,717
     - 46
     - 118,000
     - -1,042
   * - u_alloc
     - 87,162
     - 110
     - 42,200
     - -945
   * - u_jrnl
     - 82,578
     - 3
     - 18,100
     - -232
   * - u_cfg
     - 49,502
     - 112
     - 37,400
     - -2,396
   * - u_sbt
     - 40,304
     - 12
     - 18,500
     - +99
   * - u_wbuf
     - 22,868
     - 256
     - 73,100
     - -2,156
   * - u_csr
     - 18,865
     - 0
     - 2,650
     - +93
   * - u_trim
     - 13,911
     - 0
     - 1,920
     - -177

In the whole design a path is timed from the flop that launches it in the
neighbouring unit, not from a port at 40% of the cycle, so unit and top
figures differ. The top run used the committed RTL of the units not listed
under Fixes, before the GC engine was added.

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

Failing paths
-------------

In ``bft_sched`` every source port (``hrd``, ``prg``, ``ers``, ``jop`` and
``gcr``) goes through admission (a 64-way pick of the die's admission flag),
the eight channel arbiters and the die-queue update in the same cycle, and
the port ready is the arbiter grant. From a port input at 40% of the cycle the
worst path reaches the admission registers of the die queues at -599 ps, and
the readies (``prg_ready`` -464 ps, ``hrd_ready`` -436 ps) miss the 20% that
the constraint leaves for a path from input to output. The fix needs a
register slice on each source, and the port contract must then say that a
transfer is accepted into the slice rather than into the die queue: the
erase read fence (ordering rule 6) and first-in, first-out order per list are
defined by acceptance, so entries in the slices must keep port order per die
and ``hrd_space`` must count the slices. That change is not made yet.

In the whole design the worst path of ``bft_cmd_in`` (-486 ps) starts in
``bft_mapc``: its ``host_map_ready`` arrives 1,636 ps after the clock edge and
then passes the finish broadcast of ``bft_cmd_issue`` into the wait flags of
the two wait queues. Registering the finish broadcast (one more cycle before a
dependent command is released) and an earlier ``host_map_ready`` would each
remove most of it. Neither is made yet. The failing paths of the other units
are listed, worst first, in the summary that ``make synth`` prints.

