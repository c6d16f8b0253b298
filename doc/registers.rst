Register map
============

The registers sit behind the APB3 slave ``s_apb``. Addresses are 12-bit byte
addresses of 32-bit registers, word aligned. Outside reset every transfer
takes the two cycles of the APB setup and access phases with no wait state.
The read data and ``pslverr`` are selected in the setup phase and held in a
register for the access phase, so a read returns the value of the setup cycle.
``pready`` is low while ``rst_n`` is low, and an access whose setup phase fell
in reset gets one wait state after reset, in which it is selected. An access to an address that the map below does not list, or a
geometry or GC_BUF_COUNT write outside its range, is answered with ``pslverr``
and changes nothing. Writes to read-only registers and read-only bits are ignored without
an error, and unlisted bits read as zero. The C header
``sw/include/bft_regs.h`` carries every offset, reset value and field below.

After reset every register holds a value that runs the default geometry. The
simulation testbench writes the four geometry registers (8 dies, 4 planes, 128
blocks, 16 pages) and the user capacity, and leaves the rest at reset.

Configuration
-------------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - access
     - reset
     - meaning
   * - 0x000
     - ID
     - 31:0
     - RO
     - 0x4246544C
     - block identification ("BFTL")
   * - 0x004
     - VERSION
     - 31:0
     - RO
     - 0x00010000
     - major version in 31:16, minor in 15:0
   * - 0x008
     - CONTROL
     - 0
     - RO
     - 0
     - FATAL: an AXI SLVERR or DECERR was seen, cleared only by reset
   * -
     -
     - 1
     - WO
     - 0
     - COUNTER_CLEAR: writing 1 zeroes every event counter, reads 0
   * - 0x010
     - GEOM_DIES
     - 6:0
     - RW
     - 64
     - dies, 1 to 64
   * - 0x014
     - GEOM_PLANES
     - 2:0
     - RW
     - 4
     - planes per die, 1 to 4
   * - 0x018
     - GEOM_BLOCKS
     - 10:0
     - RW
     - 1,024
     - blocks per plane, 1 to 1,024
   * - 0x01C
     - GEOM_PAGES
     - 11:0
     - RW
     - 2,304
     - pages per block, 1 to 4,094. With the host idle the MAPJ superblocks
       come to rest only when a superblock has at least 256 units (dies x
       planes x pages x 4). On smaller ones every reclaim round writes more
       than half a superblock, so the rounds never end
   * - 0x020
     - L2P_BASE
     - 27:0
     - RW
     - 0x0000000
     - byte address bits 39:12 of the L2P table
   * - 0x024
     - P2L_BASE
     - 27:0
     - RW
     - 0x0200000
     - byte address bits 39:12 of the P2L area (8 GiB)
   * - 0x028
     - JRNL_BASE
     - 27:0
     - RW
     - 0x0600000
     - byte address bits 39:12 of the journal ring (24 GiB)
   * - 0x02C
     - CKPT_BASE
     - 27:0
     - RW
     - 0x0700000
     - byte address bits 39:12 of the checkpoint staging area (28 GiB)
   * - 0x030
     - GC_BUF_BASE
     - 31:0
     - RW
     - 0xC0000000
     - first buffer handle of the GC buffer pool, written with GC_BUF_COUNT
       before REPLAY, as a change while GC runs splits a relocation read and
       its program across two pools
   * - 0x034
     - GC_BUF_COUNT
     - 15:0
     - RW
     - 64
     - handles in the GC buffer pool, 32 to 65,535, so that each GC stream
       can fill a program group of four planes from held buffers
   * - 0x038
     - PAD_HANDLE
     - 31:0
     - RW
     - 0xBFFF0000
     - buffer handle programmed into padding units
   * - 0x040
     - GROUP_TIMEOUT
     - 23:0
     - RW
     - 16,384
     - cycles a program group may stay partial before it is padded
   * - 0x044
     - SUSPEND_WAIT
     - 15:0
     - RW
     - 1,024
     - cycles a read waits behind a program or erase before SUSPEND is
       sent, counted from the cycle the read holds an entry of its die queue
   * - 0x048
     - SUSPEND_LIMIT
     - 15:0
     - RW
     - 4,096
     - cycles an operation may stay suspended before RESUME is forced
   * - 0x04C
     - STARVE_LIMIT
     - 15:0
     - RW
     - 16,384
     - cycles a queued program or erase may be passed over by reads before
       it is dispatched ahead of them
   * - 0x050
     - URGENT_SUSPENDS
     - 3:0
     - RW
     - 2
     - times an urgent map/journal program, or a program that an urgent
       group waits behind, may be suspended by reads
   * - 0x054
     - HOST_SHARE
     - 7:0
     - RW
     - 3
     - host grants per GC grant on a die
   * - 0x058
     - MAP_SHARE
     - 7:0
     - RW
     - 4
     - data-program grants per map-page program grant on a die
   * - 0x05C
     - CKPT_LENGTH
     - 23:0
     - RW
     - 65,536
     - journal records since the last round start that start a checkpoint
       round
   * - 0x060
     - USER_CAPACITY
     - 30:0
     - RW
     - 0x78000000
     - units that the active namespaces may hold in total (7.5 GB of map)
   * - 0x064
     - BAD_LOAD
     - see below
     - RW
     - 0
     - factory bad-block load
   * - 0x068
     - WL_CTRL
     - 16, 15:0
     - RW
     - 0x00010040
     - bit 16 enables static wear leveling, bits 15:0 are the erase-count
       spread above which the coldest CLOSED superblock is relocated
   * - 0x06C
     - WL_RATE
     - 23:0
     - RW
     - 262,144
     - fewest cycles between two wear-leveling nominations. With wear
       leveling enabled, the erase-count spread over the superblocks that
       hold host or GC data or are free stays at most the WL_CTRL threshold
       plus 4, provided that no superblock is erased more than once in
       WL_RATE cycles and each wear-leveling victim starts within WL_RATE
       cycles of its nomination
   * - 0x070
     - MJ_RECLAIM
     - 3:0
     - RW
     - 1
     - closed map/journal superblocks (state MAPJ) kept before the oldest is
       reclaimed, 0 reclaims every one. One that lost every block is
       reclaimed whatever this value, and then retired

A write to BAD_LOAD sends one bad-block update to the superblock table in the
next cycle. The fields are the superblock in bits 9:0, the block index (die
\* 4 + plane) in bits 23:16 and the new bad bit in bit 31. A read returns the
fields last written. As an example, marking plane 2 of die 5 bad in
superblock 17 is a write of 0x80160011. Firmware loads the factory bad
blocks this way after reset and before REPLAY, which restores the grown bad
blocks over them from the checkpoint and the journal.

STARVE_LIMIT bounds only the wait of a program or erase in its queue. Once it
runs, it is suspended again each time a read has waited SUSPEND_WAIT, and only
the programs that URGENT_SUSPENDS names are limited.
Under a steady read stream a data program is therefore suspended about
tPROG / SUSPEND_WAIT times for up to SUSPEND_LIMIT cycles each. For example,
with SUSPEND_WAIT 64, SUSPEND_LIMIT 1,248 and a tPROG of 3,000 cycles, one
program took 53,000 cycles.

Changing the geometry or a DDR base is allowed only while I/O is disabled,
that is, after reset and before REPLAY completes. The block does not check this.

Interrupts
----------

The ``irq`` output is ``|(IRQ_STATUS & IRQ_MASK)``. A pulse source is
registered once on its way in, so its status bit is set two cycles after the
pulse, and it stays set until software writes 1 to it. A level source (CFGC,
FATAL, CAP_USER, SPARE_LOW and WRITE_PROTECT) sets its status bit again in every cycle in which it is present, so
clearing it takes effect only once the cause has gone (the FIFO is empty, or
the block is reset). IRQ_RAW shows the sources as they reach the status
register in the current cycle, which for a pulse source is normally 0.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - access
     - reset
   * - 0x080
     - IRQ_STATUS
     - RW1C
     - 0
   * - 0x084
     - IRQ_MASK
     - RW
     - 0
   * - 0x088
     - IRQ_RAW
     - RO
     - 0

.. list-table:: interrupt sources
   :header-rows: 1

   * - bit
     - name
     - kind
     - source
   * - 0
     - CFGC
     - level
     - the config completion FIFO is not empty
   * - 1
     - FATAL
     - level
     - AXI SLVERR or DECERR seen by the map cache
   * - 2
     - DUP_TAG
     - pulse
     - a command arrived with a tag already in flight
   * - 3
     - PROGRAM_FAIL
     - pulse
     - a program group reported PROGRAM_FAIL
   * - 4
     - ERASE_FAIL
     - pulse
     - an erase reported ERASE_FAIL
   * - 5
     - CMD_ERROR
     - pulse
     - a command completed with an error status
   * - 6
     - CKPT_DONE
     - pulse
     - a checkpoint round wrote its root
   * - 7
     - REPLAY_DONE
     - pulse
     - REPLAY finished
   * - 8
     - CFG_COMMIT
     - pulse
     - a config operation committed (counted by CFG_COMMITS)
   * - 9
     - UNMAP_DONE
     - pulse
     - a namespace unmap was released (counted by UNMAPS_DONE)
   * - 10
     - DRAIN_DONE
     - pulse
     - a die drain finished (DRAIN_STATUS done is set at the same time)
   * - 11
     - CAP_USER
     - level
     - CAP_STATUS.USER_OVER, so host commands are held off
   * - 12
     - SPARE_LOW
     - level
     - CAP_STATUS.SPARE_LOW
   * - 13
     - WRITE_PROTECT
     - level
     - CAP_STATUS.WRITE_PROTECT

Event counters
--------------

Each counter is 64 bits wide and counts one event a cycle from reset, or from
the last COUNTER_CLEAR. An event reaches its counter two cycles after its
pulse, so a counter can trail the completion that reports its event by up to
16 cycles. The low word is at the listed offset and the high word
at offset + 4. Reading a low word copies the high word of the same counter
into a shadow register in the same cycle, and reading any high word returns
that shadow. Software therefore reads LO and then HI for a consistent value.
Counters are read-only.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - counts
   * - 0x100
     - CMD_READ
     - READ commands that pass the decode checks
   * - 0x108
     - CMD_WRITE
     - WRITE commands that pass the decode checks
   * - 0x110
     - CMD_TRIM
     - TRIM commands that pass the decode checks
   * - 0x118
     - CMD_FLUSH
     - FLUSH commands that pass the decode checks
   * - 0x120
     - UNITS_READ
     - host units read
   * - 0x128
     - UNITS_WRITTEN
     - host units written
   * - 0x130
     - NAND_READS
     - NAND READ operations issued
   * - 0x138
     - PROGRAMS
     - NAND PROGRAM operations issued, including those sent without their
       fenced planes (a group dropped at a fence is not counted)
   * - 0x140
     - ERASES
     - NAND ERASE operations issued
   * - 0x148
     - MAP_HITS
     - map-cache hits
   * - 0x150
     - MAP_MISSES
     - map-cache misses
   * - 0x158
     - ERRORS
     - commands completed with an error status
   * - 0x160
     - DUP_TAGS
     - duplicate-tag commands
   * - 0x168
     - PROGRAM_FAILS
     - PROGRAM_FAIL statuses
   * - 0x170
     - ERASE_FAILS
     - ERASE_FAIL statuses
   * - 0x178
     - FLIPS_OK
     - slot flips whose CAS succeeded
   * - 0x180
     - FLIPS_DEAD
     - slot flips whose CAS failed
   * - 0x188
     - PAD_UNITS
     - padding units programmed: the pad units of the PROGRAMs counted by
       PROGRAMS, less those of planes left out at a fence. Each is counted as
       its DATA beat is prepared, so while ``m_nand`` stalls the count can
       run ahead of the beats on the port
   * - 0x190
     - JRNL_UNITS
     - journal units issued
   * - 0x198
     - TRIMS_DONE
     - trim ranges finished
   * - 0x1A0
     - MAP_WRITEBACKS
     - dirty map segments written back
   * - 0x1A8
     - SUSPENDS
     - SUSPEND commands sent
   * - 0x1B0
     - TRIM_SEGMENTS
     - segment unmaps issued by the trim engine
   * - 0x1B8
     - JRNL_RECORDS
     - journal records appended
   * - 0x1C0
     - GC_VICTIMS
     - victims chosen by GC
   * - 0x1C8
     - GC_RELOCATED
     - units placed on a GC stream for relocation
   * - 0x1D0
     - GC_CAS_FAILS
     - relocation flips whose CAS failed because the host replaced the entry
   * - 0x1D8
     - GC_LOST
     - map entries set to LOST after an uncorrectable relocation read
   * - 0x1E0
     - PACE_STALLS
     - cycles in which a host WRITE unit was ready to take its write-buffer
       slot and pacing held it back
   * - 0x1E8
     - GC_ERASES
     - erases of emptied victims requested by GC
   * - 0x1F0
     - CFG_COMMITS
     - config operations committed (epoch flips of NS_CREATE, NS_RESIZE,
       NS_DELETE, GC_TUNE, DIE_RETIRE and STREAM_MAP)
   * - 0x1F8
     - UNMAPS_DONE
     - namespace unmaps released: the removed range of a shrink or a delete
       is unmapped, its release record is durable and its extents are free
   * - 0x500
     - WL_MOVES
     - superblocks taken by GC as wear-leveling victims
   * - 0x508
     - GROWN_BAD
     - blocks of pool superblocks marked bad after a program or an erase
       failure. A root candidate that fails is marked bad by the journal
       alone and is not counted
   * - 0x510
     - DRAIN_UNITS
     - units relocated by a die drain
   * - 0x518
     - SB_RETIRED
     - superblocks retired by a take or a GC erase that left no good
       block, which includes a superblock loaded all bad over BAD_LOAD once
       a take reaches it. Superblocks that REPLAY restores RETIRED are not
       counted
   * - 0x520
     - SUMMARY_SCANS
     - victims whose P2L came from a scan of the map region, because their
       summary read UNCORRECTABLE or they had no summary address
   * - 0x528
     - SUMMARY_WRITES
     - summaries written again on the map/journal stream, one per accepted
       run: after a summary program failure, for a die being drained, before
       the map/journal superblock that holds one is reclaimed or released by
       REPLAY, and for each superblock whose P2L REPLAY rebuilt. A run placed
       again is counted once

A command refused with DUP_TAG, FATAL, BAD_OPCODE, WRITE_PROTECT or
BAD_COUNT is not counted by CMD_READ, CMD_WRITE, CMD_TRIM or CMD_FLUSH, and
one refused with NS_INACTIVE or LBA_RANGE is.

Status
------

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - meaning
   * - 0x200
     - CFG_EPOCH
     - 7:0
     - current configuration epoch. The config snapshot holds no epoch, so
       after a REPLAY it is 0, or the epoch of the last CONFIG record that
       the journal walk replayed, and the first commit after a REPLAY that
       replayed none takes epoch 1
   * - 0x204
     - IO_ENABLE
     - 1, 0
     - I/O is enabled (0, set by a successful REPLAY), and host commands are
       accepted (1, HOST_ENABLE: bit 0 set and CAP_STATUS.USER_OVER clear)
   * - 0x208
     - FREE_SBS
     - 10:0
     - superblocks in the free pool
   * - 0x20C
     - LIVE_SLOTS
     - 12:0
     - write-buffer slots in use
   * - 0x210
     - JRNL_APPEND
     - 31:0
     - journal records appended
   * - 0x214
     - JRNL_DURABLE
     - 31:0
     - journal records durable on NAND that REPLAY reaches from the newest
       root, which FLUSH waits for
   * - 0x218
     - MJ_DURABLE_POS
     - 31:0
     - map/journal stream position below which everything is programmed
   * - 0x21C
     - DRAIN_STATUS
     - 31:16, 13:8, 1, 0
     - superblocks still to visit (31:16), the die being or last drained
       (13:8), done (1, set when a drain finishes and cleared when the next
       one starts) and busy (0)
   * - 0x220
     - RETIRED_LO
     - 31:0
     - retired-die mask, dies 31 to 0
   * - 0x224
     - RETIRED_HI
     - 31:0
     - retired-die mask, dies 63 to 32
   * - 0x228
     - WL_SPREAD
     - 15:0
     - highest minus lowest erase count over the superblocks that are
       neither reserved nor retired, from the last whole sweep pass
   * - 0x22C
     - CAP_LIMIT
     - 31:0
     - the capacity limit of the committed configuration (the interface
       specification, "Capacity rule")
   * - 0x230
     - CAP_FLOOR
     - 31:0
     - the active sizes above which WRITEs and TRIMs are refused
   * - 0x234
     - ACTIVE_UNITS
     - 31:0
     - sum of the sizes of the active namespaces
   * - 0x238
     - CAP_STATUS
     - 3:0
     - USER_OVER (0, a firmware change left USER_CAPACITY above CAP_LIMIT,
       as the interface specification's "Capacity rule" gives), SPARE_LOW (1,
       ACTIVE_UNITS above CAP_LIMIT), WRITE_PROTECT (2, ACTIVE_UNITS above
       CAP_FLOOR) and VALID (3, a whole pass has run since reset; the other
       bits and the three registers above read 0 until then)

All status registers are read-only and read 0 in the cycle after reset.

Debug window
------------

The superblock table entry of one superblock is read in three steps. Software
writes the superblock number to DBG_SBT_CTRL, polls until DONE is set, and
reads the 64-bit entry from DBG_SBT_LO and DBG_SBT_HI. A write while BUSY is
set is ignored.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - meaning
   * - 0x300
     - DBG_SBT_CTRL
     - 9:0
     - superblock (RW)
   * -
     -
     - 30
     - BUSY (RO), the read is in progress
   * -
     -
     - 31
     - DONE (RO), the entry registers hold the last read; cleared by the next
       write
   * - 0x304
     - DBG_SBT_LO
     - 19:0
     - valid count
   * -
     -
     - 23:20
     - state
   * -
     -
     - 24
     - unclean
   * - 0x308
     - DBG_SBT_HI
     - 15:0
     - erase count
   * -
     -
     - 23:16
     - bad blocks in the superblock, the set bits of its bad-map row, which
       include the blocks of a retired die as the section "SBT snapshot" of
       :doc:`formats` gives
   * - 0x310
     - DBG_CLEAN
     - 0
     - START (WO): write back every dirty map segment
   * -
     -
     - 30
     - BUSY (RO)
   * -
     -
     - 31
     - DONE (RO), cleared by the next START

Writing START sends one CLEAN_ALL operation to the map cache. DONE is set
when its result comes back, and at that point every segment that was dirty
when the operation was accepted has been written to DDR. A START while BUSY is
set is ignored. The register block takes its result in the cycle in which
``mres_valid`` is high for client CSR, which the map cache raises only in the
cycle that the result moves.

Config completion FIFO
----------------------

Completions of config operations wait in a 16-entry FIFO. The config unit
stalls its completions while the FIFO is full, so software must drain it.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - bits
     - meaning
   * - 0x400
     - CFGC_STATUS
     - 4:0
     - entries in the FIFO (RO)
   * - 0x404
     - CFGC_DATA_LO
     - 31:0
     - bits 31:0 of the oldest completion (RO)
   * - 0x408
     - CFGC_DATA_HI
     - 31:0
     - bits 63:32 of the oldest completion (RO); the read removes it

Reading the data registers of an empty FIFO returns 0 and removes nothing. The
completion holds the sequence number in bits 15:0, the operation in 23:16, the
status in 27:24, the second-completion flag in bit 28 and the information word
in 63:32.

File sizes
----------

The files below pass 600 lines. Most of each is its port list, declarations
and the port connections of its instances, and the statements that remain
(the last column, counted without blank lines, comments, declarations,
connections and lone ``begin``, ``end`` and ``else``) stay well under the
600-line guide, so each is kept as one module.

.. list-table::
   :header-rows: 1

   * - file
     - lines
     - statements
   * - ``bft_csr.v``
     - 713
     - 317
