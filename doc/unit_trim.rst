Trim engine (bft_trim)
======================

``bft_trim`` unmaps GMI ranges in the background. ``bft_cmd_in`` hands it a
range on ``trq`` once ordering rule 2 allows (the architecture, Ordering), and
gets ``trdone`` back when the range is unmapped and every count decrement it
caused has been handed over. ``bft_cfg`` hands it the removed ranges of a
shrink or a delete on ``nsq``, one piece at a time, and gets ``nsdone`` back
for each. The engine cuts a range into segment UNMAP operations, issues them
back to back, and turns the old values that the map cache returns into
valid-count decrements and previous-value drops.

Interfaces
----------

.. list-table::
   :header-rows: 1

   * - bundle
     - kind
     - content
   * - ``trq``
     - valid/ready
     - id (3 bits), first GMI, count 1 to 65,536
   * - ``trdone``
     - pulse
     - id of a finished range
   * - ``nsq``
     - valid/ready
     - a namespace piece: first GMI, count 1 to 2^20 (21 bits), fence
   * - ``nsdone``
     - pulse
     - the namespace piece is finished
   * - ``host_cmd``, ``host_cpl``
     - watched
     - the s_cmd and m_cpl handshakes of the block, with the command tag and
       the completion record, for the fence
   * - ``trim_map``
     - map operation
     - UNMAP, ``gmi`` = segment base + first entry, ``value[5:0]`` = last
       entry, ``ctx[3:0]`` = id (8 for a namespace piece)
   * - ``mres``
     - result stream
     - one result per row touched, taken when ``mres_valid`` is high with
       client TRIM and op UNMAP
   * - ``tcnt``
     - valid/ready
     - decrement the valid count of superblock ``sb``
   * - ``tdrop``
     - valid/ready
     - a trim replaced BUFRES(``slot``)
   * - ``trim_events``
     - pulses
     - SEGMENT per operation issued, DONE per ``trdone``

Up to eight ranges wait in the range queue, and the id of a range must not be
reused before its ``trdone``. For example, a TRIM of 200 units from GMI 0x3C
becomes five operations: entries 60 to 63 of segment 0, all of segments 1, 2
and 3, and entries 0 to 3 of segment 4 (GMI 0x100, value 3).

Namespace pieces and the fence
------------------------------

A namespace piece has its own segment generator and internal id 8, beside the
eight ids of host ranges. ``nsq_ready`` is high only when no namespace piece
is open, so the next piece is taken after the ``nsdone`` of the one before.
When both generators have work they take turns, one segment each, so a
namespace unmap of a whole extent (16,384 segments) neither holds host TRIMs
back for long nor is starved by them.

The removed range of a shrink or a delete can still be the target of commands
accepted before the commit, and ordering rule 2 puts its unmap after every
older command. ``bft_trim_fence`` keeps one bit per tag, set when s_cmd
accepts a command with that tag and cleared when m_cpl carries its
completion: a DONE record that is not DUP_TAG, or the READ_UNIT record flagged
last. A DONE with DUP_TAG belongs to the refused copy and leaves the command
in flight alone. Both handshakes are registered with their tags before the
tag decode, because the block's readies settle late in the cycle, so the set
follows the ports one cycle later. When a piece with ``nsq_fence`` is taken,
the set in flight together with the registered acceptance and less the
registered completion is copied, which covers every command accepted before
the piece, completions clear the copy,
and the piece issues no segment until the copy is empty, which an OR tree of
two registered stages reports no earlier than four cycles after the copy. A
command has had its last map operation accepted by the time it completes, so
the fence is stronger than rule 2 asks, at the cost of 2,048 flops. Later
pieces of the same namespace need no fence, because no newer command can
reach the removed range.

Issue and the row buffer
------------------------

Operations are issued one a cycle into a two-entry output slice, so
``trim_map_ready`` ends at the slice. Each one first
reserves a place in the 16-row buffer for every row result it will return,
which is the number of 8-entry rows between its first and last entry (one to
eight). An operation is issued only while the rows held plus the rows reserved
leave room for its own, so every row result finds a place,
``trim_mres_ready`` is tied high outside reset, and the map-cache result
stream never waits on this unit. Results of different operations may come back
in any order.

A result is taken in every cycle in which ``mres_valid`` is high for client
TRIM, because ``bft_mapc`` raises ``mres_valid`` only in the cycle that its
result moves. The result stream arrives late in the cycle, so a row is packed
and registered in the cycle it is taken and enters the buffer, releases its
reservation and counts against its range in the next. Each row is packed as
one entry per masked old value: a NAND value becomes a decrement of its block field, which is the
superblock, and BUFRES(s) becomes a drop of slot s. UNMAPPED and LOST values
need nothing, and entries outside ``mres_row_mask`` are ignored.

Drain and completion
--------------------

The head row gives up one decrement or drop a cycle, into the two-entry
``tcnt`` or ``tdrop`` output slice, so with both readies high the engine
delivers one a cycle, and the readies end at the slices. The drain never stalls the result stream, only the issue of further
operations once the buffer is full of reservations.

Each range keeps a count of operations in flight and a flag set when its last
segment has been issued. The row that carries ``mres_last`` of the range's
last outstanding operation is marked final when it enters the buffer. When
that row leaves the buffer, the drain pauses until both output slices are
empty, and ``trdone`` (or ``nsdone`` for id 8) pulses in the
next cycle. So the done pulse comes at least three cycles after the last row
result of the range, after the journal has taken that row, and after every
decrement and drop of the range has been accepted.

Reset
-----

Reset empties the range queue, the namespace piece, the fence's tag set and
the row buffer, and drops every reservation and pending done pulse.
``trq_ready`` and ``nsq_ready`` are low while ``rst_n`` is low and in the first
cycle after it.

Verification
------------

``make unit-trim`` runs ``dv/unit/trim/tb_trim.cpp`` with assertions on and
from random initial state. Its map model returns the rows of each operation
in order but interleaves operations at random latency, mixes in results of
other clients, and puts NAND values outside the row mask. It checks every
operation against the segments of its range (found by the id in its context),
every decrement and drop against the old values exactly once, and each
``trdone`` and ``nsdone``: after every result of the range, after every
decrement of the range was accepted, and not in the cycle of its last row. A
host model accepts and completes commands with random tags, including DUP_TAG
DONEs, READ_UNITs that are not the last and RELEASE records, and the
testbench checks that a fenced piece issues nothing while a command accepted
before it is still in flight. The bound checker keeps the rows held plus
reserved within 16 and ``trim_mres_ready`` high, and checks that a fenced
piece issues nothing while its fence holds.

.. list-table::
   :header-rows: 1

   * - test
     - content
   * - edges
     - counts 1, 2, 7 to 9, 63 to 65, 127 to 129 and 65,536 at five alignments
   * - random
     - 200 random ranges, some overlapping, with backpressure
   * - random_slow_consumers
     - 80 ranges with ``tcnt_ready`` and ``tdrop_ready`` at 10%
   * - drain_rate
     - one range of 65,536 units with both readies high, measures the drain
       rate (must be at least 0.9 a cycle)
   * - reset_mid_traffic
     - five resets in the middle of traffic with namespace pieces and host
       commands, then ranges and a fenced piece offered from the first cycle
       after reset
   * - ns_fence
     - 40 namespace pieces of 1 to 2^20 units, two thirds fenced, beside host
       ranges and a stream of about 300,000 host commands
   * - ns_extent
     - a whole extent as one fenced piece, a 65,536-unit host range and a
       second piece, both generators busy

At seed 11 all seven tests pass, and also at seeds 1 to 4. ns_fence finishes 40 pieces, 29 of which
waited for older commands, and drain_rate delivers 1.000 decrements a cycle.
With the fence forced open, ns_fence fails at its first fenced piece.
