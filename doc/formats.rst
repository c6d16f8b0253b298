NAND-resident formats
=====================

Everything that Bressay-FTL writes to NAND for its own use goes on the
map/journal stream: journal units, checkpoint map pages, directory units and,
on the root candidates, root pages. Every structure is a whole number of 4 KiB
units, and every multi-byte field is little-endian. Byte *i* of a 256-bit DDR
beat is bits ``8i+7:8i``, so a unit staged in DDR reads as the same bytes on
NAND.

A checkpoint round writes map pages, directory units, index units and the
two snapshots to the map/journal stream, and a root page to a root candidate.
REPLAY reads them back with the rules below.

Journal unit
------------

A journal unit is one 4 KiB unit: a 16-byte header followed by up to 510
records of 8 bytes.

.. list-table:: journal unit
   :header-rows: 1

   * - bytes
     - field
     - value
   * - 0 to 3
     - magic
     - 0x4A524E4C (bytes ``4C 4E 52 4A``)
   * - 4 to 7
     - sequence
     - 0 for the first unit after a format or a REPLAY, then one more per
       unit, wrapping
   * - 8 to 9
     - count
     - number of records, 1 to 510
   * - 10 to 11
     - flags
     - bit 0 set when the unit was closed before it was full (FLUSH, config
       commit or checkpoint start); other bits zero
   * - 12 to 15
     - first record number
     - the journal append count of the unit's first record, wrapping
   * - 16 + 8 *i* to 23 + 8 *i*
     - record *i*
     - 64-bit record, for *i* below count

Bytes past the last record are undefined and must be ignored. The first
record number of a unit is the previous unit's first record number plus its
count, so a decoder can check that no unit is missing. Records appear in the
order the journal appended them.

A replay walk reads the map/journal stream in stripe order from the unit that
holds the root's CKPT_START: unit 0 to 3 of each plane, planes in order, dies
in order, then the next page. Planes at or above ``GEOM_PLANES`` and dies at
or above ``GEOM_DIES`` are not read, and bad blocks are read like any other
(they read erased or unreadable). After the last page of a superblock the
walk goes on at page 0 of the superblock named by the latest NEXT_MAP_SB
record it applied, or by the CKPT_START record it started from. A unit is
erased when its read returns status ERASED. Content never makes a unit
erased, because a map page that begins with UNMAPPED entries, a directory
unit of UNMAPPED words and a summary unit of pad words all begin with 32
bytes of ones. The walk skips an unreadable
unit, a unit without the magic (map pages, directory units, padding) and a
journal unit whose sequence is not the next one expected (a copy left behind
when a failed program was reissued). It ends after a full stripe of
consecutive erased units (``4 * GEOM_PLANES * GEOM_DIES``), or at the end of
a superblock with no successor. Within an accepted unit it applies records 0
to count - 1.

Every journal unit that the block reports durable (JRNL_DURABLE, which FLUSH
waits for) lies on this walk from the newest root. When the stream enters a
superblock that no NEXT_MAP_SB record programmed in the superblock before it
names, because every block of that superblock failed before its middle, it
filled before its successor could be taken, or the record's unit was placed in
the new superblock, the units from there on are reported durable only once a
checkpoint round started after that point has written its root. Its
CKPT_START lies past the entry, so the walk from it reaches them.

Records
-------

A record is one 64-bit word. Bit 63 selects a map-set record. Every other
record carries a 5-bit type in bits 62:58, and the remaining 58 bits depend on
the type.

.. list-table:: map set (bit 63 = 1)
   :header-rows: 1

   * - bits
     - field
   * - 63
     - 1
   * - 62:32
     - GMI
   * - 31:0
     - new map value of the GMI (a NAND PUA or LOST)

.. list-table:: other records (bit 63 = 0)
   :header-rows: 1

   * - type
     - name
     - fields
   * - 0
     - PAD
     - every bit zero; never counted in a unit
   * - 1
     - TRIM
     - 57:33 segment (GMI bits 30:6), 32:12 zero, 11:6 first entry, 5:0 last
       entry. Entries first to last of the segment become UNMAPPED
   * - 2
     - SB_OPEN
     - 9:0 superblock, 12:10 open-superblock stream of bft_alloc, 57:13 zero
   * - 3
     - SB_CLOSE
     - 9:0 superblock, 41:10 PUA of summary unit 0 (UNMAPPED when the
       superblock closes without a summary), 57:42 zero
   * - 4
     - SB_ERASE
     - 9:0 superblock, 25:10 erase count after the erase, 57:26 zero
   * - 5
     - BAD_BLOCK
     - 9:0 superblock, 17:10 block index (die * 4 + plane), 57:18 zero
   * - 6
     - CONFIG
     - 57:54 operation, 53:46 new epoch, 45:41 namespace, 40:31 low 10 bits of
       the operation's sequence number, 30:0 argument (the size for NS_CREATE
       and NS_RESIZE, 0 for NS_DELETE, {policy, reserve, high, low} in 24:0
       for GC_TUNE, the die in 5:0 for DIE_RETIRE, otherwise {arg0[3:0],
       arg1[1:0]}). An NS_RESIZE to a smaller size and an NS_DELETE leave
       [new size, old size) unmapping.
       Operation 9 releases the unmapping range of the namespace: it carries
       the current epoch (no flip), sequence 0 and the size kept (0 after a
       delete), and is appended only once the unmap records of the range
       were appended
   * - 7
     - NEXT_MAP_SB
     - 9:0 superblock that the map/journal stream opens next, 57:10 zero.
       ``bft_alloc`` takes that superblock once the stream is half way
       through the one before it, and appends SB_OPEN and then NEXT_MAP_SB
       for it.
       The NEXT_MAP_SB record closes its journal unit, so the unit lies in
       the superblock that the stream leaves
   * - 8
     - CKPT_START
     - 41:10 checkpoint round number, counted from 0 after reset, 42 set
       when 9:0 holds the superblock of the latest NEXT_MAP_SB record
       appended before it, 57:43 zero (and 9:0 zero when 42 is clear)
   * - 9
     - SUMMARY_SET
     - 9:0 superblock, 41:10 PUA of unit 0 of its summary written again on
       the map/journal stream, 57:42 erase count of the superblock (the count
       that its last SB_ERASE carried). It replaces the summary address that
       the close record or an earlier SUMMARY_SET gave, but only while the
       superblock is CLOSED or VICTIM with that erase count, so a record
       that lands after the superblock was collected and reused changes
       nothing

For example, a CAS that flips GMI 0x0123_4567 to PUA 0x8400_1A06 is journaled
as ``0x8123_4567_8400_1A06``, stored as bytes ``06 1A 00 84 67 45 23 81``. A
trim of entries 5 to 63 of segment 0x12345 is ``0x0402_468A_0000_017F``.

Map set and trim records hold absolute values, so applying a record twice, or
applying one whose effect a checkpoint page already holds, gives the same map.

Checkpoint map page
-------------------

A map page is one 4 KiB unit holding the 1,024 map entries of GMIs
``1024 p`` to ``1024 p + 1023`` as 32-bit words, entry *i* at byte ``4 i``. A
page never holds a BUFRES value: each BUFRES(s) is written as the previous
value that slot s holds, which is a NAND PUA, UNMAPPED or LOST. Sixteen
consecutive pages form a map page group, the unit of the dirty bitmap, and a
round always writes all 16 pages of a dirty group.

Directory unit
--------------

Directory unit *k* is one 4 KiB unit of 1,024 32-bit PUAs and covers the
1,024 map pages of extent *k* (GMIs ``k << 20`` to ``(k << 20) + 2^20 - 1``).
Word *j* gives the PUA of the newest checkpointed copy of map page
``1024 k + j``, or UNMAPPED (0xFFFF_FFFF) when the page has never been
checkpointed since the format, in which case every entry of that page is
UNMAPPED. A round writes directory unit *k* only when it wrote a page of
extent *k*.

Index unit
----------

Index unit *u* (0 or 1) is one 4 KiB unit of 1,024 32-bit PUAs. Word *i*
gives the PUA of the newest copy of directory unit ``1024 u + i``, or
UNMAPPED when that directory unit has never been written, in which case the
whole extent is UNMAPPED. Every round writes both index units.

SBT snapshot
------------

The SBT snapshot is up to eleven 4 KiB units. Units 0 and 1 hold the 1,024
superblock entries as 64-bit words, entry *b* at byte ``8 b`` of the 8 KiB
pair (unit ``b >> 9``). Unit 2 holds the summary address of superblock *b*
as a 32-bit word at byte ``4 b``: the PUA of its summary unit 0, or UNMAPPED
when it has none. Summary unit *k* lies *k* positions after unit 0 in the
placement order of the superblock that holds unit 0, which is the
superblock itself or, for a summary written again, a map/journal
superblock. Units 3 to 10 hold the bad maps, one 256-bit row per
superblock: the row of superblock *b* is at byte ``32 b`` of the 32 KiB
(unit ``3 + (b >> 7)``, one DDR beat), and its bit ``4 d + p`` is set when
block *b* of plane *p* on die *d* is bad, factory or grown, as the bad maps
of ``bft_sbt`` held it when the round read that row. The blocks of a
retired die count as bad in every superblock opened after the DIE_RETIRE
commits, and in the map/journal superblock open at the commit, while the
die is drained and after. For example, a grown
bad block on die 5, plane 2 of superblock 130 sets bit 22 of the row at
byte 64 of unit 4. A round writes only the bad-map units that hold a
superblock below ``GEOM_BLOCKS`` (one unit on the small geometry) and its
root names the others UNMAPPED, so their rows are all zero. Each entry is
read from ``bft_sbt`` during the round:

.. list-table:: SBT snapshot entry
   :header-rows: 1

   * - bits
     - field
   * - 19:0
     - valid count
   * - 23:20
     - state (``bft_sbt`` codes, MAPJ 7 for a closed map/journal superblock)
   * - 24
     - unclean
   * - 47:32
     - erase count
   * - 55:48
     - bad-block count
   * - others
     - as ``bft_sbt`` returns them (zero)

Config snapshot
---------------

The config snapshot is two 4 KiB units of the active bank of ``bft_cfg``.
Unit 0 holds the 32 namespace entries as 64-bit words, namespace *n* at byte
``8 n``, the unmapping end of namespace *n* as a 64-bit word at byte
``256 + 8 n`` (``bft_cfg`` snapshot address 2,080 + *n*; 31:0 the end, 0 when
nothing is unmapping), the GC tuning at byte 512 (address 2,112; 7:0 low,
15:8 high, 23:16 reserve, 24 policy), the retired-die mask at byte 520
(address 2,113; bit d for die d), the stream map at byte 528 (address 2,114;
bits ``2s + 1:2s`` give the host open superblock of stream *s*, so the map
after reset reads 0xE4E4_E4E4), and zero from byte 536 on. Unit 1 holds the 2,048 extent table
entries as 16-bit words, entry *i* at byte ``2 i``, with the 11-bit extent
index in bits 10:0. Bits 15:11 of word *i* hold the clean mark of extent *i*
(the extent with that number, not the one that entry *i* names) in steps of
64 pages, that is ``floor(mark / 64)``, 0 to 16. The clean mark of an extent
is the number of its map pages, from page 0 up, known to hold their proper
content since the format. For example, word 5 = 0x2003 says that entry 5 of
the extent table is extent 3 and that at least pages 0 to 255 of extent 5
are clean.

.. list-table:: namespace entry
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - size in LBAs
   * - 42:32
     - index of the namespace's first extent table entry
   * - 55:44
     - number of extents, up to 2,048
   * - 62
     - unmapping: LBAs [size, unmapping end) are still to be unmapped, and
       the count includes their extents
   * - 63
     - active
   * - others
     - as ``bft_cfg`` returns them (zero)

Root page
---------

A root is one 16 KiB page programmed to block 0, plane 0 of a root candidate
(dies 0 to 3), at the next free page of that block. Its four 4 KiB units are
identical copies. Bytes 0 to 99 of a unit hold the root, and bytes 100 to 4,095
are undefined and must be ignored.

.. list-table:: root
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 3
     - magic 0x52544642 (``BFTR``)
   * - 4 to 7
     - format version, 3
   * - 8 to 11
     - root sequence: 1 for the first root after a format, then one more per
       root
   * - 12 to 15
     - PUA of the journal unit that holds the round's CKPT_START (its latest
       copy, when the unit was reissued)
   * - 16 to 19
     - sequence number of that journal unit
   * - 20 to 23
     - record number (append count) of the CKPT_START record
   * - 24 to 27
     - checkpoint round number, as in the CKPT_START record
   * - 28 to 31
     - extents covered (below the table)
   * - 32 to 35, 36 to 39
     - PUA of index unit 0 and 1
   * - 40 to 43, 44 to 47
     - PUA of SBT snapshot unit 0 and 1
   * - 48 to 51, 52 to 55
     - PUA of config snapshot unit 0 and 1
   * - 56 to 59
     - flags: bit 0 set on the first root after a format, other bits zero
   * - 60 to 63
     - PUA of SBT snapshot unit 2
   * - 64 + 4 *k* to 67 + 4 *k*
     - PUA of SBT snapshot unit 3 + *k* (bad maps), *k* below 8, UNMAPPED
       when the unit lies past the geometry
   * - 96 to 99
     - CRC-32 (IEEE 802.3, reflected, initial and final value 0xFFFF_FFFF) of
       bytes 0 to 95

A unit is a valid root when its magic, version and CRC are right. REPLAY
also takes a root of version 2, which ends with its CRC of bytes 0 to 63
at bytes 64 to 67 and names no bad-map unit. REPLAY from such a root
restores no bad map from the snapshot, only the BAD_BLOCK records of the
walk. REPLAY
reads every candidate block: it finds the first erased page by bisection
(a page that reads ERASED or as all ones is erased, an unreadable page counts
as programmed) and reads down from the page below
it to the first valid root, which is the newest root of that block. It takes
the valid root with the highest root sequence (compared as wrapping 32-bit
numbers). It then reads both index units, the directory units they name for
extents below the covered count and the map pages those name, and writes
every other page of those extents with UNMAPPED. An extent without a
directory unit is written whole with UNMAPPED when an active namespace of
the config snapshot uses it, and left alone otherwise. The clean mark of an
extent that was written starts at the full extent, and that of any other
extent at 0, because the map region does not survive the cut. It walks the journal from the unit in bytes 12 to 15, expecting the
sequence in bytes 16 to 19, and applies every record whose record number
(the unit's first record number plus its index) is at least the one in bytes
20 to 23. After the config snapshot and before the walk, every bad-map row
of the snapshot is ORed into the bad maps of ``bft_sbt``, which already
hold the factory bad blocks loaded over APB, and the walk marks the block of
every BAD_BLOCK record it applies. Only superblocks below ``GEOM_BLOCKS``
are loaded. Every PUA that a root names lies in the durable prefix of the
map/journal stream when the root is programmed.

The covered extents are ``ceil(USER_CAPACITY / 2^20) + 32``, at most 2,048.
Every namespace can end in a partial extent and ``bft_cfg`` takes the lowest
free extent, so no extent in use lies above that count.

Checkpoint area in DDR
----------------------

The checkpoint keeps its staging copies and its live directory in DDR at
``CKPT_BASE << 12``, in 4 KiB pages counted from ``CKPT_BASE``:

.. list-table::
   :header-rows: 1

   * - pages
     - content
   * - 0 to 63
     - map page staging, four groups of 16 pages
   * - 64, 65
     - SBT snapshot units 0 and 1
   * - 66, 67
     - config snapshot units 0 and 1
   * - 68 to 71
     - root staging, the four units of the root page
   * - 72
     - SBT snapshot unit 2 (summary addresses)
   * - 73 to 80
     - SBT snapshot units 3 to 10 (bad maps)
   * - 81 to 125
     - unused
   * - 126, 127
     - index units 0 and 1 (live, written in place)
   * - 128 + *k*
     - directory unit *k* (live, written in place), *k* below 2,048

The area takes 2,176 pages (8.5 MiB). The index and directory pages are the
staging copies that the round hands over, so they change only after their
last handed-over copy is durable. A format fills pages 126 to
``127 + extents`` with UNMAPPED, and nothing of the map region (map pages are
filled when a namespace that needs them is created). REPLAY reads the index
and directory units of the root back into pages 126 on, the snapshots into
pages 64 to 67 and 72 to 80, the root candidates' pages into page 68, and uses pages
0 to 63 as a ring for the journal units it walks.
