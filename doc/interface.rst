Bressay-FTL interface specification
===================================

Bressay-FTL sits between the NVMe front end, the firmware, the DDR5 controller
and eight NAND channel controllers. It moves addresses and buffer handles,
never data. Everything here is what can be seen at the ports of ``bft_top``,
and a testbench can be written from this page, the register map
(:doc:`registers`) and the NAND-resident formats (:doc:`formats`) alone.

There is one clock (``clk``, 575 MHz target) and one synchronous active-low
reset (``rst_n``). Every valid/ready port follows the usual rules: a transfer
happens in a cycle where both are high, and a source that raised valid keeps
it and its payload stable until the transfer.

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - content
   * - ``s_cmd_valid``, ``s_cmd_ready``, ``s_cmd_data``
     - in
     - 128
     - host command descriptors
   * - ``m_cpl_valid``, ``m_cpl_ready``, ``m_cpl_data``
     - out
     - 64
     - completion records
   * - ``s_cfg_valid``, ``s_cfg_ready``, ``s_cfg_data``
     - in
     - 128
     - config operations
   * - ``s_apb_*``
     - in
     - 32 data, 12 address
     - APB3 slave for registers (``psel``, ``penable``, ``pwrite``,
       ``paddr``, ``pwdata``, ``prdata``, ``pready``, ``pslverr``)
   * - ``irq``
     - out
     - 1
     - level interrupt, high while any unmasked status bit is set
   * - ``m_axi_*``
     - out
     - 256 data, 40 address, 4 ID
     - AXI4 master to the DDR5 controller
   * - ``m_nand_valid[c]``, ``m_nand_ready[c]``, ``m_nand_data[64c+63:64c]``
     - out
     - 8 x 64
     - NAND command beats to channel controller c
   * - ``s_nstat_valid[c]``, ``s_nstat_ready[c]``, ``s_nstat_data[32c+31:32c]``
     - in
     - 8 x 32
     - NAND status from channel controller c

Addresses and map values
------------------------

A namespace LBA is a 32-bit number of 4 KiB units. A namespace is a list of
extents of 2^20 units, so its LBA l maps to the global map index (GMI)
``extent[ns][l >> 20] * 2^20 + (l & 0xFFFFF)``. A physical unit address (PUA)
is 32 bits:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 31:26
     - die (die d is on channel d mod 8)
   * - 25:24
     - plane
   * - 23:14
     - block, which is also the superblock number
   * - 13:2
     - page
   * - 1:0
     - 4 KiB unit within the 16 KiB page

Page 4,095 never addresses NAND. Map entries with that page field are special:
all ones is UNMAPPED, ``0xFFFFFFFE`` is LOST (data lost to an uncorrectable
relocation read), and a value whose bits 31:24 are zero is BUFRES(s), the data
of write-buffer slot ``s = {bits 23:14, bits 1:0}``. Superblock 0 is never
used for data, and block 0 of plane 0 on dies 0 to 3 holds the root
candidates.

Host commands
-------------

.. list-table:: s_cmd descriptor
   :header-rows: 1

   * - bits
     - field
   * - 103:100
     - opcode: 1 READ, 2 WRITE, 3 TRIM, 4 FLUSH
   * - 99:96
     - stream (WRITE), 0 to 15
   * - 94:90
     - namespace
   * - 89:80
     - tag, unique among commands in flight
   * - 79:64
     - count minus one
   * - 63:32
     - first LBA
   * - 31:0
     - buffer handle of unit 0 (READ destination, WRITE source)

Bits 127:104 and 95 are reserved and ignored. READ and WRITE carry 1 to 256
units and unit i uses handle ``buf + i``, taken modulo 2^32. TRIM carries 1 to
65,536 units. FLUSH ignores namespace, LBA, count and buffer, and is global.
A tag is in flight from the acceptance of its command until the last record
of the command is generated, which can be before that record is taken on
``m_cpl``.

``s_cmd_ready`` is low during reset, while the block initialises its tables
after reset, until a REPLAY has completed, and while USER_CAPACITY breaks the
capacity rule (HOST_ENABLE in the IO_ENABLE register shows both). After
that the block accepts a burst of commands at one a cycle. A READ or WRITE
waits on ``s_cmd`` while the commands of its kind before it fill the block's
queue for that kind, which happens when pacing holds WRITEs or when READs
wait for them, and the commands behind it wait with it. The active-trim table
has eight entries. A TRIM needs two free entries to pass acceptance and then
holds one, or two when it crosses an extent boundary. A TRIM that finds fewer
than two free is taken but waits in acceptance, and the commands behind it
wait on ``s_cmd``.

Completion records
------------------

.. list-table:: m_cpl record
   :header-rows: 1

   * - bits
     - field
   * - 63:60
     - type: 1 DONE, 2 READ_UNIT, 3 RELEASE
   * - 59:56
     - DONE: status. READ_UNIT: outcome
   * - 55
     - READ_UNIT: last record of the command
   * - 53:50
     - DONE: opcode of the command
   * - 49:40
     - tag (DONE, READ_UNIT)
   * - 39:32
     - READ_UNIT: unit index within the command
   * - 31:0
     - READ_UNIT, RELEASE: buffer handle

.. list-table:: DONE status
   :header-rows: 1

   * - code
     - name
     - meaning
   * - 0
     - OK
     - WRITE acknowledged, TRIM finished, FLUSH durable
   * - 1
     - BAD_OPCODE
     - opcode not 1 to 4
   * - 2
     - NS_INACTIVE
     - namespace not active in the command's epoch
   * - 3
     - LBA_RANGE
     - last LBA at or past the namespace size, or past 2^32 - 1
   * - 4
     - BAD_COUNT
     - READ or WRITE of more than 256 units
   * - 5
     - DUP_TAG
     - the tag is already in flight; the command in flight is unaffected
   * - 6
     - WRITE_PROTECT
     - WRITE or TRIM while the active sizes are above CAP_FLOOR (see
       `Spare and write-protect`_)
   * - 7
     - FATAL
     - the block saw an AXI error and refuses commands until reset
   * - 8
     - NOT_READY
     - a command left translation without its answer. A working block
       never reports it, so the testbench treats it as a fault

A command that fails decode gets the first status that applies, in this
order: DUP_TAG, FATAL, BAD_OPCODE, WRITE_PROTECT, BAD_COUNT, LBA_RANGE for a
range past 2^32 - 1, and then NS_INACTIVE or LBA_RANGE from the namespace
table.

.. list-table:: READ_UNIT outcome
   :header-rows: 1

   * - code
     - name
     - handle field
   * - 0
     - NAND
     - the READ's own ``buf + i``, which now holds the data
   * - 1
     - HIT
     - the write buffer that holds the data; copy it before its RELEASE
   * - 2
     - ZERO
     - the READ's own ``buf + i``; the unit is unmapped and reads as zeros
   * - 3
     - MEDIA
     - the READ's own ``buf + i``; uncorrectable or LOST, no data

A READ gets exactly one READ_UNIT record per unit, in any order, and the last
one emitted has bit 55 set. A READ has no DONE record unless it fails
acceptance checks, in which case it gets one DONE with the error and no unit
records. WRITE, TRIM and FLUSH get exactly one DONE each. A rejected command
changes nothing.

Every unit of an acknowledged WRITE produces exactly one RELEASE of its handle,
once the unit is on NAND or has been overwritten or trimmed. The host must not
reuse a write handle before its RELEASE. A HIT record for a handle is always
emitted before the RELEASE of that handle.

Read and write ordering
~~~~~~~~~~~~~~~~~~~~~~~~

Overlapping commands take effect in acceptance order. For every unit, a READ
returns the data of the latest WRITE accepted before the READ on that LBA, or
ZERO if a TRIM was accepted after that WRITE, or ZERO if the LBA has never been
written since its namespace was created. Commands accepted after the READ never
affect it. The same rule orders WRITE after WRITE and TRIM after WRITE. Only the
completion order is free: DONE and READ_UNIT records of different commands may
come in any order.

A FLUSH completes when every WRITE and TRIM accepted before it, and the map
change it made, is durable on NAND, so it survives a power cut: REPLAY
recovers every write that was accepted before a FLUSH that completed. Program
failures can leave the journal in a map/journal superblock that the replay
walk from the newest root does not reach (every block of the superblock
before it failed before its middle, for example, see :doc:`formats`, Journal
unit). The block then starts a checkpoint round at once, and FLUSH
completions, config completions and GC erases that depend on that part of
the journal wait until the round has written its root. A WRITE or
TRIM accepted after a FLUSH waits until that FLUSH completes when it overlaps
a WRITE of an older flush generation that is not yet durable, and it may also
wait without such an overlap. READs never wait for a FLUSH. At most four
flush generations are open, and a fifth FLUSH waits in acceptance. A
generation stops being open when the DONE of its FLUSH is generated, which
can be before ``m_cpl`` takes it.

.. list-table:: Requests meeting on one address or resource
   :header-rows: 1

   * - case
     - outcome
   * - READ and WRITE on one LBA
     - acceptance order decides, as above
   * - two WRITEs on one LBA
     - the later accepted wins; both get DONE and release their handles
   * - TRIM and WRITE on one LBA
     - acceptance order decides
   * - READ of a unit whose WRITE is still buffered
     - HIT with the write handle, before that handle's RELEASE
   * - two commands with one tag in flight
     - the second gets DONE with DUP_TAG
   * - READs to a die whose queue is full
     - they wait; reads of other dies continue
   * - a TRIM while fewer than two active-trim entries are free
     - ``s_cmd`` takes no command until TRIMs in flight complete and free
       two entries (3,700 to 3,900 cycles behind TRIMs of 8,192 units, for
       example)
   * - FLUSH while writes are in the buffer
     - partial program groups are padded and programmed
   * - config commit and commands of the changed namespace
     - commands keep the epoch and translation of their acceptance; order free
       between commands of different epochs that do not overlap
   * - a WRITE accepted before a shrink or delete, to the removed range
     - the WRITE completes normally; the background unmap runs after it
       completes, so the range reads ZERO if it is regrown
   * - a command accepted after a shrink or delete, to the removed range
     - DONE with LBA_RANGE (shrink) or NS_INACTIVE (delete)
   * - a grow and commands of the same namespace
     - commands accepted after the commit may use the new range, which reads
       ZERO until written

Config operations
-----------------

.. list-table:: s_cfg descriptor
   :header-rows: 1

   * - bits
     - field
   * - 7:0
     - operation
   * - 23:8
     - sequence number, returned in the completion
   * - 28:24
     - namespace
   * - 63:32
     - argument 0
   * - 95:64
     - argument 1
   * - 127:96
     - argument 2

.. list-table:: operations
   :header-rows: 1

   * - code
     - operation
     - arguments
   * - 1
     - NS_CREATE
     - ns, arg0 = size in units
   * - 2
     - NS_RESIZE
     - ns, arg0 = new size
   * - 3
     - NS_DELETE
     - ns
   * - 4
     - GC_TUNE
     - arg0 = low, high, reserve in bytes 0 to 2, in superblocks; arg1 =
       policy (0 greedy, 1 cost-benefit)
   * - 5
     - DIE_RETIRE
     - arg0 = die
   * - 6
     - STREAM_MAP
     - arg0 = stream 0 to 15, arg1 = host open superblock 0 to 3. After
       reset stream s uses host open superblock s mod 4
   * - 7
     - CHECKPOINT
     - none
   * - 8
     - REPLAY
     - none; accepted only while I/O is disabled

Every operation ends with a 64-bit completion in the config completion FIFO,
read over APB, and raises the config interrupt: bits 15:0 sequence, 23:16
operation, 27:24 status, 28 set on the second completion of a CHECKPOINT,
63:32 information (the new epoch, or the root information). Statuses are 0 OK,
1 BAD_OP, 2 BAD_ARG, 3 NO_CAPACITY, 4 UNSUPPORTED, 5 BAD_STATE, 6 FATAL,
7 BUSY. Code 9 and codes above 8 complete BAD_OP.

An operation that changes the configuration commits at an epoch boundary.
Commands accepted in the cycle after the commit see the new configuration, and
commands accepted before keep the translation they took. The commit waits for
no command. Its completion is posted when the journal record of the change is
durable. Before REPLAY has completed, NS_CREATE, NS_RESIZE, NS_DELETE, GC_TUNE,
STREAM_MAP and CHECKPOINT complete BAD_STATE. A failed operation changes
nothing.

.. list-table:: namespace and tuning errors
   :header-rows: 1

   * - case
     - status
   * - NS_CREATE of an active namespace, or with size 0
     - BAD_ARG
   * - NS_RESIZE or NS_DELETE of a namespace that is not active (unknown
       namespace), NS_RESIZE to size 0
     - BAD_ARG
   * - NS_CREATE, NS_RESIZE or NS_DELETE of a namespace that is being
       deleted (its unmap not yet released)
     - BUSY
   * - NS_CREATE or a grow that would take the active sizes past
       USER_CAPACITY or CAP_LIMIT (see `Capacity rule`_), or needs more
       extents than are free
     - NO_CAPACITY
   * - GC_TUNE with low not below high, reserve not below low, or policy
       above 1
     - BAD_ARG
   * - GC_TUNE whose levels give a capacity limit below USER_CAPACITY
     - NO_CAPACITY

NS_RESIZE to a larger size (a grow, or the same size) has the map pages of the
new range filled with UNMAPPED before it commits, so the new range reads
ZERO. NS_RESIZE to a smaller size (a shrink) and NS_DELETE commit at once. The
removed LBAs are unmapped in the background, after every command accepted
before the commit has completed, and their extents become free only when that
unmap is durable. The UNMAP_DONE interrupt and counter mark the end of each
such background unmap. An NS_RESIZE or NS_DELETE of a namespace whose earlier
shrink is still being unmapped waits in the queue until that unmap is done and
then applies, so operations on one namespace apply in queue order, and the
operations queued behind it wait too. A full queue holds ``s_cfg_ready`` low.

GC_TUNE sets the free-superblock levels at which GC starts (low) and stops
(high), the reserve below which host writes stop, and the victim policy. The
values take effect at its commit. After reset they are low 8, high 12,
reserve 3 and greedy, which suit the small geometry of 128 superblocks. A
superblock with a failed program is collected whatever the levels, so the GC
counters can move while the pool is above high.

Capacity rule
~~~~~~~~~~~~~

GC can only keep up if the data superblocks always hold a victim worth
collecting, so the block bounds the units that namespaces may hold. The bound
is called the capacity limit. It is computed from the programmed geometry,
the retired dies, the superblock table, MJ_RECLAIM and the committed GC_TUNE,
with these quantities:

.. list-table::
   :header-rows: 1

   * - symbol
     - value
   * - K
     - blocks of a superblock in service: (GEOM_DIES less the retired dies
       below GEOM_DIES) x GEOM_PLANES
   * - N
     - nominal units of a superblock: K x GEOM_PAGES x 4
   * - D
     - nominal data units of a superblock: N - GEOM_PAGES, because one unit
       of every page row holds the summary
   * - g
     - the GC minimum gain in data units: floor(N / 16), the normal share of
       a victim request (see the GC unit description)
   * - G
     - pool superblocks: superblocks 1 to GEOM_BLOCKS - 1 that are not
       RETIRED. A superblock loaded all bad over BAD_LOAD stays in G, with
       its blocks in B, until a take finds no good block in it and retires it
   * - B
     - bad blocks of the pool superblocks, counted only on dies in service
       and planes below GEOM_PLANES
   * - U
     - raw good data units: (G x K - B) x GEOM_PAGES x 4 - G x GEOM_PAGES
   * - h
     - the high level GC works toward: max(high, reserve + 3, 5) of the
       committed GC_TUNE, which is the level that GC pacing applies after
       its own floors
   * - H
     - superblocks held out of the data pool: 10 + MJ_RECLAIM + h
   * - P
     - data superblocks: G - H

The held superblocks are the four host streams, the two GC streams, the
map/journal stream and its successor (which is also the journal reserve), two
victims in flight, the MAPJ superblocks that MJ_RECLAIM keeps, and the free
superblocks up to h. Each of them is counted at the nominal D, so bad blocks
among them can only make the limit safer. Then

   CAP_LIMIT = U - H x D - P x g, or 0 when that is negative or P is not
   above 0.

The spare P x g is what makes a victim always worth taking. The valid units
sit in at most the user capacity C, and the good data units of the P data
superblocks are at least U - H x D. If C is at most U - H x D - P x g, the
data superblocks have at least P x g units that hold nothing, so by
pigeonhole one of them has at least g, and that superblock passes the gain
check of a normal victim request (valid count at most D - g). Greedy GC
therefore frees at least g units with every victim and the pool can always
climb back to h.

The rule holds when USER_CAPACITY is at most CAP_LIMIT. The block enforces
it as follows.

* NS_CREATE and a grow complete NO_CAPACITY when the active sizes with the
  new size pass USER_CAPACITY or CAP_LIMIT.
* GC_TUNE completes NO_CAPACITY when USER_CAPACITY is above the limit
  computed with its own levels. The argument checks (BAD_ARG) come first.
* DIE_RETIRE completes NO_CAPACITY when USER_CAPACITY is above the limit
  computed with the die retired, after the checks of its own table.
* CAP_STATUS.USER_OVER is set when a firmware change leaves USER_CAPACITY
  above CAP_LIMIT. A firmware change is reset, a new value of USER_CAPACITY,
  MJ_RECLAIM or a geometry register, or a GC_TUNE from the config queue that
  commits new high or reserve levels. Only a new value counts, so writing
  USER_CAPACITY with the value it holds decides nothing. The first complete
  pass on the committed state that starts after the change, with no further
  change before it ends, sets USER_OVER when USER_CAPACITY is above the
  CAP_LIMIT it computes and clears it otherwise. Every later pass clears it
  as soon as CAP_LIMIT is at least USER_CAPACITY, and no other pass sets it.
* A CAP_LIMIT that falls for any other reason never sets USER_OVER. That
  covers grown bad blocks, retired superblocks and retired dies found in
  service, and everything that REPLAY restores: the GC_TUNE levels of the
  config snapshot and of replayed records, the retired-die mask, the bad
  maps and the retired superblocks. Such a fall shows only in SPARE_LOW and
  WRITE_PROTECT (see `Spare and write-protect`_).
* While USER_OVER is set, the CAP_USER interrupt is raised and
  ``s_cmd_ready`` stays low, so no host command is accepted. Commands
  already accepted go on, and config operations, GC and checkpoints go on.
  REPLAY completes as usual and the IO_ENABLE register reads 1, but
  HOST_ENABLE (bit 1) reads 0. Writing a legal USER_CAPACITY, or a GC_TUNE
  or MJ_RECLAIM that makes the value legal, opens ``s_cmd`` again, and so
  does any other rise of CAP_LIMIT to USER_CAPACITY or above.

Each operation's capacity check starts a fresh computation after the
operation leaves the queue, so it sees the inputs of that moment. Besides
these, the limit is recomputed continuously from the committed state, so it
is decided again whenever any of its inputs changes. A pass takes at most 256
cycles, so CAP_LIMIT, CAP_FLOOR and the CAP_STATUS bits follow a register
write or a commit within 512 cycles. While REPLAY runs, the passes keep the
bad-block count, the retired superblocks and the retired-die mask of the
moment REPLAY was accepted, and take the restored ones when it completes. The
settings that REPLAY restores are therefore judged before the losses that it
restores, in whatever order the snapshot and the journal bring them. A grown
bad block, a retired superblock or a retired die first needs a recount of the
bad maps. The recount reads one superblock in every cycle that the table's
bad-map port is idle and settles within 2 x (GEOM_BLOCKS + 8) such cycles, so
the bits follow within about 800 cycles on the small geometry and 2,600 cycles
on the default one when the port is otherwise idle.

For example, the small geometry (8 dies, 4 planes, 128 blocks, 16 pages, no
bad blocks, MJ_RECLAIM 1) has K = 32, N = 2,048, D = 2,032, g = 128 and
G = 127. The WA measurement runs GC_TUNE low 6, high 8, reserve 4, so h = 8
and its namespace of 202,752 units is legal:

.. list-table::
   :header-rows: 1

   * - geometry
     - GC_TUNE
     - h
     - H
     - P
     - CAP_LIMIT
   * - small
     - reset (8, 12, 3)
     - 12
     - 23
     - 104
     - 198,016
   * - small
     - low 4, high 5, reserve 2, the tightest
     - 5
     - 16
     - 111
     - 211,344
   * - small
     - low 6, high 8, reserve 4 (WA measurement)
     - 8
     - 19
     - 108
     - 205,632
   * - default (64 dies, 4 planes, 1,024 blocks, 2,304 pages)
     - reset
     - 12
     - 23
     - 1,000
     - 2,209,536,000
   * - default
     - the tightest
     - 5
     - 16
     - 1,007
     - 2,225,002,752
   * - 16 blocks per plane, 4 pages (15 pool superblocks of 508 data units)
     - reset
     - 12
     - 23
     - -8
     - 0
   * - 16 blocks per plane, 4 pages
     - the tightest
     - 5
     - 16
     - -1
     - 0
   * - 32 blocks per plane, 4 pages (31 pool superblocks)
     - reset
     - 12
     - 23
     - 8
     - 3,808
   * - 32 blocks per plane, 4 pages
     - the tightest
     - 5
     - 16
     - 15
     - 7,140

At the default geometry D = 2,356,992 and g = 147,456, and both limits are
above the USER_CAPACITY reset value of 2,013,265,920 (the 7.5 GB map). A pool
of 15 superblocks holds out more superblocks than it has, so no namespace is
legal on it at any GC_TUNE, and the smallest pool that runs one at the
tightest levels has 17 superblocks.

Spare and write-protect
~~~~~~~~~~~~~~~~~~~~~~~

Grown bad blocks and retired superblocks lower U and G while the drive runs,
so the namespaces already created can end up above the rule. The active sizes
(ACTIVE_UNITS, the sum of the sizes of the active namespaces as committed,
lowered by a shrink or a delete at its commit) are compared with two levels.
USER_OVER does not follow this fall of CAP_LIMIT (see `Capacity rule`_), so
the host keeps access to a drive configured at the limit and only these two
levels respond:

.. list-table::
   :header-rows: 1

   * - condition
     - outcome
   * - ACTIVE_UNITS at most CAP_LIMIT
     - normal operation
   * - ACTIVE_UNITS above CAP_LIMIT
     - CAP_STATUS.SPARE_LOW is set and the SPARE_LOW interrupt raised
   * - ACTIVE_UNITS above CAP_FLOOR
     - also CAP_STATUS.WRITE_PROTECT and the WRITE_PROTECT interrupt. Every
       WRITE and TRIM that passes decode completes DONE with status
       WRITE_PROTECT (6) and changes nothing

CAP_FLOOR is U - H x D - P x floor(g / 4), or 0 when that is negative or P is
not above 0. It keeps a quarter of the spare, which is what GC needs for the
sixty-fourth gain it accepts while pacing holds the host at the floor, so the
block still frees space at the floor. READs, FLUSH, CHECKPOINT and REPLAY go
on while write-protected, and so do WRITEs and TRIMs already accepted. A
FLUSH completes as usual. NS_RESIZE to a smaller size and NS_DELETE are
allowed and lower ACTIVE_UNITS, and the write-protect ends when ACTIVE_UNITS
is at most CAP_FLOOR again (within 512 cycles). Both interrupts are level
sources.

For example, the small geometry at the reset GC_TUNE has CAP_FLOOR =
104 x 2,032 - 104 x 32 = 208,000. A namespace of 198,016 units (the limit) becomes
SPARE_LOW with the first grown bad block, which takes 64 data units, and
write-protected once 9,984 more units are lost, for example after 157 grown
bad blocks or five retired superblocks.

A power cut keeps these outcomes. Take a small-geometry drive at GC_TUNE low
6, high 8, reserve 4 with USER_CAPACITY and one namespace at that limit,
205,632 units, and 200 grown bad blocks when the power is cut. After reset the
firmware writes USER_CAPACITY 205,632 before REPLAY, which is above the
198,016 of the reset levels, so USER_OVER is set. REPLAY loads the levels, the
limit is 205,632 again and USER_OVER clears. When REPLAY completes, the bad
blocks lower CAP_LIMIT to 192,832 and CAP_FLOOR to 203,200, both below the
namespace, so SPARE_LOW and WRITE_PROTECT are set and ``s_cmd`` opens. READs
are served and WRITEs and TRIMs complete WRITE_PROTECT. A USER_CAPACITY written
after that at 192,832 or below leaves I/O on, and one above it sets USER_OVER.


DIE_RETIRE takes a die out of service while I/O runs. Its checks are made in
the order of the table below, and a refused DIE_RETIRE changes nothing and does
not advance the epoch. Once it commits, no superblock opened from the next
cycle on places anything on the die, and every host and GC superblock that was
open at the commit is closed. A GC superblock is padded to its close. A host
superblock first takes the WRITE units that were admitted against its room,
and is padded to its close while no admitted unit waits for it. The valid units on the die are then
relocated in the background (the drain, see DRAIN_STATUS in :doc:`registers`),
followed by a checkpoint round that moves every map page and root off the die.
The queue moves on as soon as the config record is durable, so later
operations commit while the drain runs. The DIE_RETIRE completion (status OK,
the new epoch as information) is posted only when the record is durable and
the drain is done, which is also when DRAIN_DONE is raised, so its completion
may come after those of later operations. Until then reads of units that have
not moved still go to the die, so the die must stay readable. A retired die is
never programmed again. An erase walk that reaches the die in the cycle after
the retirement commits still erases it there, because the erase port reads
the mask from a flop. That superblock holds no valid data, and no later erase
goes to the die. The retired-die mask is kept in the config
snapshot and in the config record, so it survives a power cut. A cut before
the record is durable recovers with the die in service, and after it with the
die retired; in that case the drain starts again by itself when REPLAY
completes and posts no completion.

.. list-table:: DIE_RETIRE errors
   :header-rows: 1

   * - case
     - status
   * - before REPLAY has completed
     - BAD_STATE
   * - die not below GEOM_DIES
     - BAD_ARG
   * - die already retired
     - BAD_STATE
   * - fewer than two dies would be left, or USER_CAPACITY above the raw
       units of the dies left (dies x planes x blocks x pages x 4)
     - NO_CAPACITY
   * - a drain is running, or the completion of the previous DIE_RETIRE is
       not yet posted
     - BUSY
   * - USER_CAPACITY above the capacity limit computed with the die
       retired (see `Capacity rule`_)
     - NO_CAPACITY

A power cut during a commit recovers either the old or the new configuration,
depending on whether the config record is in the durable journal. A removed
range whose unmap was not durable at the cut is unmapped again after REPLAY,
and its extents stay out of use until then.

REPLAY with no valid root formats the drive: every superblock but 0 becomes
free and is erased before first use, no namespace is active, the factory bad
blocks loaded over APB are kept, and a first root is written. The format
writes nothing to the DDR map region. NS_CREATE has the map pages of the new
namespace filled with UNMAPPED before it commits, one DDR beat per eight
entries of new map space, which adds to the create's completion time.
REPLAY's completion enables I/O.

Map/journal superblocks that the map/journal stream has filled show state
MAPJ (7) in the debug window while their content may still be needed. The
block keeps at most MJ_RECLAIM of them (:doc:`registers`) and reclaims the
oldest beyond that once two checkpoint rounds have written their roots after
it was marked, after which it shows CLOSED with count 0 and GC erases it like
any other victim. CHECKPOINT rounds count, and while no CHECKPOINT is pending
the block runs rounds of its own. So, once I/O is enabled and the host is
idle, the number of MAPJ superblocks falls to at most MJ_RECLAIM and stays
there while CHECKPOINT rounds run, provided that the superblock is at least
the size that the GEOM_PAGES row of :doc:`registers` gives.
A power cut at any point of a reclaim loses nothing: REPLAY
recovers every flushed write. Rounds that a reclaim runs post no config
completion, count as rounds for the CKPT_LENGTH trigger and write roots with
the next root sequence numbers, so the root sequence of a CHECKPOINT
completion can step by more than one. A map/journal superblock that lost every
block is reclaimed whatever MJ_RECLAIM says, and the GC erase that follows
finds no good block and retires it (SB_RETIRED). Until then it stays in G with
its blocks counted in B, like any superblock with no good block.

Map memory (m_axi)
------------------

Every burst is INCR with 32-byte beats (``awsize`` = ``arsize`` = 5). Each
internal client has its own AXI ID, and the block accepts any interleaving of
read data between IDs. The DDR regions are set by registers as 4 KiB-aligned
bases:

.. list-table::
   :header-rows: 1

   * - region
     - content
   * - L2P
     - map entry of GMI g at ``base + 4 g``, little-endian 32-bit words
   * - P2L
     - GMI of each unit of the open superblocks (:doc:`unit_alloc`)
   * - journal ring
     - journal units waiting to be programmed (:doc:`formats`)
   * - checkpoint staging
     - map pages copied for a checkpoint program

An SLVERR or DECERR response sets the fatal status and interrupt, and every
later command completes with FATAL until reset.

NAND command beats (m_nand)
---------------------------

Each operation is a header beat followed by its data beats, sent without
interleaving on one channel. Bits 63:60 give the kind.

.. list-table:: header beat
   :header-rows: 1

   * - bits
     - field
   * - 63:60
     - 1 READ, 2 PROGRAM, 3 ERASE, 4 SUSPEND, 5 RESUME
   * - 59:56
     - plane mask (PROGRAM, ERASE)
   * - 47:32
     - op id, returned in the status
   * - 31:0
     - PUA: die, plane and unit (READ), block and page

.. list-table:: data beat
   :header-rows: 1

   * - bits
     - field
   * - 63:60
     - 8 DATA
   * - 59
     - reference kind: 0 buffer handle, 1 DDR unit address (byte address
       divided by 4,096)
   * - 58
     - last beat of the operation
   * - 31:0
     - reference

A READ has one data beat, the destination of the unit. A PROGRAM writes one
page on every plane of its mask, and has four data beats per plane, in
ascending plane and then unit order, each naming the source of the unit. An
ERASE erases the block on every plane of its mask and has no data beat.
SUSPEND and RESUME carry only the die and have no data beat and no status. The
block sends at most one READ, PROGRAM or ERASE to a die until its status
returns, except that after a SUSPEND it may send READs to the die, followed by
a RESUME. While an ERASE is suspended, the block may also send the PROGRAMs of
an urgent map/journal group to the die (always to another block than the one
being erased). Each of these operations runs alone and returns its status
before the next one or the RESUME is sent. A SUSPEND that finds nothing running and a RESUME that finds nothing
suspended are ignored by the channel controller.

Pages of a block are programmed in ascending order, and a plane that has not
failed in the block takes every page. Once a PROGRAM to a block
of a data or map/journal superblock has returned PROGRAM_FAIL for plane p, no
later PROGRAM with p in its mask goes to that block of that die until the block
has been erased, however many other blocks of the die have failed. A later
PROGRAM of the block is sent without p in its mask instead, unless no plane is
left. The channel controller moves the data between NAND and the buffer
manager or DDR by the reference.

NAND status (s_nstat)
---------------------

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - op id
   * - 19:16
     - 0 OK, 1 PROGRAM_FAIL, 2 ERASE_FAIL, 3 UNCORRECTABLE, 4 ERASED
   * - 25:20
     - die
   * - 27:26
     - failing plane

Every READ, PROGRAM and ERASE gets exactly one status. The channel
controller may hold a status while ``s_nstat_ready`` is low.

A READ of a page that has not been programmed since its block was last erased
returns ERASED, and its data reads as all ones. The channel controller detects
this itself, so content never decides it: a programmed page that happens to
read as all ones returns OK. A page whose program was cut by a power loss
counts as programmed and reads UNCORRECTABLE. Only REPLAY expects ERASED (the
end of the journal walk and the root search). Every other reader takes it as a
failed read, as it takes UNCORRECTABLE.

.. list-table::
   :header-rows: 1

   * - reader
     - outcome of an ERASED read
   * - host READ
     - a MEDIA record for the unit, as for UNCORRECTABLE
   * - GC relocation read
     - the entry is set to LOST, as for UNCORRECTABLE
   * - GC summary read
     - the summary is bad and the victim is found by a map scan
   * - summary writer, NAND source
     - the summary is left where it is
   * - REPLAY checkpoint, snapshot and directory loads
     - the load fails
   * - REPLAY journal walk
     - the position is erased
   * - REPLAY root search
     - the page is erased

Reset
-----

The reset is synchronous and clears every control state. While ``rst_n`` is
low and until the block has initialised its RAM-backed tables, ``s_cmd_ready``
and ``s_cfg_ready`` are low, ``m_cpl_valid``, ``m_axi_*valid`` and
``m_nand_valid`` are low. While ``rst_n`` is low, ``m_axi_rready``,
``m_axi_bready``, ``s_nstat_ready`` and ``s_apb_pready`` are low too, so no
transfer completes on any port. An APB access started during reset is held by its master and completes in the
second cycle after reset with the register's reset value. After reset
the block accepts APB and s_cfg only, until a REPLAY completes. DDR and buffer
contents are not assumed to survive a reset. A reset in the middle of traffic
abandons every command in flight without completion, as a power cut does.
The AXI port of the DDR5 controller and the channel controllers must be reset
with ``rst_n``, as AXI requires one reset for both ends of an interface, so no
response to an operation issued before a reset arrives after it.

Start-up
--------

The firmware programs the geometry, the DDR region bases and the pad handle,
loads the factory bad blocks, sends REPLAY, waits for its completion, and then
creates namespaces. The small simulation geometry is 8 dies, 4 planes, 128
blocks and 16 pages.
