NAND-resident formats
=====================

Everything that Bressay-FTL writes to NAND for its own use goes on the
map/journal stream: journal units, checkpoint map pages, directory units and,
on the root candidates, root pages. Every structure is a whole number of 4 KiB
units, and every multi-byte field is little-endian. Byte *i* of a 256-bit DDR
beat is bits ``8i+7:8i``, so a unit staged in DDR reads as the same bytes on
NAND.

The current RTL writes journal units only. The checkpoint map page, directory
and root layouts below are the ones the checkpoint round will write, fixed now
so that replay and the harness can be built against them. The SBT snapshot and
the config snapshot have no layout yet.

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
     - 0 for the first unit after a format, then one more per unit, wrapping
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

A replay walk reads the stream positions from its start in order. It skips an
unreadable position, a position whose first four bytes are not the magic (map
pages, directory units, padding) and a journal unit whose sequence is not the
next one expected (a copy left behind when a failed program was reissued). It
stops at the first erased position. Within an accepted unit it applies records
0 to count - 1.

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
     - 9:0 superblock, 57:10 zero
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
       and NS_RESIZE, otherwise {arg0[3:0], arg1[1:0]})
   * - 7
     - NEXT_MAP_SB
     - 9:0 superblock that the map/journal stream opens next, 57:10 zero
   * - 8
     - CKPT_START
     - 41:10 checkpoint round number, counted from 0 after reset, 9:0 and
       57:42 zero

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
consecutive pages form a map page group, the unit of the dirty bitmap and of
one program group.

Directory unit
--------------

Directory unit *k* is one 4 KiB unit of 1,024 32-bit PUAs. Word *j* gives the
NAND location of the latest checkpointed copy of map page ``1024 k + j``, or
UNMAPPED (0xFFFF_FFFF) when the page has never been checkpointed, in which
case replay fills it with UNMAPPED. The full 1.875 Gi-entry map needs 1,920
directory units.

Root page
---------

A root is one 16 KiB page programmed to block 0, plane 0 of one of the root
candidates (dies 0 to 3), written to two good candidates in turn.

.. list-table:: root page
   :header-rows: 1

   * - bytes
     - field
   * - 0 to 3
     - magic 0x52544642 (``BFTR``)
   * - 4 to 7
     - format version, 1
   * - 8 to 11
     - root sequence, one more than the previous root
   * - 12 to 15
     - stream position of the journal unit that holds the round's CKPT_START
   * - 16 to 19
     - sequence number of that journal unit
   * - 20 to 21
     - index of the CKPT_START record within that unit
   * - 22 to 23
     - number of directory units that follow
   * - 24 to 27
     - append count of the CKPT_START record
   * - 28 to 31
     - map pages covered (user capacity in whole extents times 1,024)
   * - 32 to 35
     - PUA of the first SBT snapshot unit
   * - 36 to 37
     - number of SBT snapshot units
   * - 38 to 39
     - next map superblock
   * - 40 to 43
     - PUA of the config snapshot
   * - 44 to 59
     - zero
   * - 60 to 63
     - CRC-32 (IEEE 802.3, reflected, initial and final value 0xFFFF_FFFF) of
       the 16 KiB page with these four bytes taken as zero
   * - 64 to 8,255
     - PUA of directory unit *k* at byte ``64 + 4 k``, for *k* below the count
   * - rest
     - zero

Each root goes to the next free page of its candidate's block 0. Replay reads
every candidate block up to its first erased page, keeps the pages that carry
the magic, version 1 and a good CRC, and takes the one with the highest root
sequence (compared as wrapping 32-bit numbers). It then walks the journal from
the stream position in bytes 12 to 15 and applies records from the CKPT_START
record on.
