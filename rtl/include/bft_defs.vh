// Bressay-FTL shared widths, codes, fields and formats
`ifndef BFT_DEFS_VH
`define BFT_DEFS_VH

// ---------------------------------------------------------------------------
// Sizes
// ---------------------------------------------------------------------------
`define BFT_TAG_W 10
`define BFT_TAGS 1024
`define BFT_NS_W 5
`define BFT_NAMESPACES 32
`define BFT_LBA_W 32
`define BFT_CNT_W 16
`define BFT_STREAM_W 4
`define BFT_HANDLE_W 32
`define BFT_GMI_W 31
`define BFT_EXTENT_W 11
`define BFT_EXTENTS 2048
`define BFT_EXTENT_SHIFT 20
`define BFT_EPOCH_W 8
`define BFT_GEN_W 2
`define BFT_GENS 4
`define BFT_MAX_XFER 256
`define BFT_UNIT_IDX_W 8

// Write-buffer slots
`define BFT_SLOT_W 12
`define BFT_SLOTS 4096

// Host read pool (op ids of host reads)
`define BFT_RPOOL_W 10
`define BFT_RPOOL 1024

// Granule tracker
`define BFT_GRANULE_SHIFT 8
`define BFT_GRANULE_HASH_W 12

// Active-trim table
`define BFT_TRIM_ID_W 3
`define BFT_TRIMS 8

// Geometry maxima
`define BFT_DIE_W 6
`define BFT_DIES 64
`define BFT_CHANNELS 8
`define BFT_PLANE_W 2
`define BFT_PLANES 4
`define BFT_BLOCK_W 10
`define BFT_BLOCKS 1024
`define BFT_PAGE_W 12
`define BFT_UNIT_W 2
`define BFT_SB_W 10
`define BFT_SBS 1024
`define BFT_BADMAP_W 256
`define BFT_VCOUNT_W 22
`define BFT_ECOUNT_W 16

// Open superblock streams of bft_alloc
`define BFT_OSB_W 3
`define BFT_OSB_HOST0 3'd0
`define BFT_OSB_HOST1 3'd1
`define BFT_OSB_HOST2 3'd2
`define BFT_OSB_HOST3 3'd3
`define BFT_OSB_GC_HOT 3'd4
`define BFT_OSB_GC_COLD 3'd5
`define BFT_OSB_MJ 3'd6
`define BFT_OSB_SPARE 3'd7

// Program groups
`define BFT_GROUP_W 8
`define BFT_GROUPS 256
`define BFT_GROUP_UNITS 16
`define BFT_GUNIT_W 4

// ---------------------------------------------------------------------------
// Physical unit address (PUA) and map values
// ---------------------------------------------------------------------------
`define BFT_PUA_W 32
`define BFT_PUA_DIE 31:26
`define BFT_PUA_PLANE 25:24
`define BFT_PUA_BLOCK 23:14
`define BFT_PUA_PAGE 13:2
`define BFT_PUA_UNIT 1:0
`define BFT_PAGE_SPECIAL 12'hFFF

// Special values carry page 4,095; the remaining 20 bits are {pua[31:14], pua[1:0]}
`define BFT_MAP_UNMAPPED 32'hFFFF_FFFF
`define BFT_MAP_LOST 32'hFFFF_FFFE
`define BFT_IS_SPECIAL(v) ((v[13:2]) == 12'hFFF)
`define BFT_IS_BUFRES(v) (((v[13:2]) == 12'hFFF) && ((v[31:24]) == 8'd0))
`define BFT_BUFRES(s) {8'd0, s[11:2], 12'hFFF, s[1:0]}
`define BFT_BUFRES_SLOT(v) {v[23:14], v[1:0]}
`define BFT_IS_NAND(v) ((v[13:2]) != 12'hFFF)

// ---------------------------------------------------------------------------
// Host command descriptor (s_cmd)
// ---------------------------------------------------------------------------
`define BFT_CMD_W 128
`define BFT_CMD_BUF 31:0
`define BFT_CMD_LBA 63:32
`define BFT_CMD_CNT 79:64
`define BFT_CMD_TAG 89:80
`define BFT_CMD_NS 94:90
`define BFT_CMD_STREAM 99:96
`define BFT_CMD_OPC 103:100

`define BFT_OPC_W 4
`define BFT_OPC_READ 4'd1
`define BFT_OPC_WRITE 4'd2
`define BFT_OPC_TRIM 4'd3
`define BFT_OPC_FLUSH 4'd4

// ---------------------------------------------------------------------------
// Completion record (m_cpl)
// ---------------------------------------------------------------------------
`define BFT_CPL_W 64
`define BFT_CPL_TYPE 63:60
`define BFT_CPL_STATUS 59:56
`define BFT_CPL_LAST 55
`define BFT_CPL_OPC 53:50
`define BFT_CPL_TAG 49:40
`define BFT_CPL_UNIT 39:32
`define BFT_CPL_HANDLE 31:0

`define BFT_CPLT_DONE 4'd1
`define BFT_CPLT_UNIT 4'd2
`define BFT_CPLT_RELEASE 4'd3

// Command status
`define BFT_ST_OK 4'd0
`define BFT_ST_BAD_OPCODE 4'd1
`define BFT_ST_NS_INACTIVE 4'd2
`define BFT_ST_LBA_RANGE 4'd3
`define BFT_ST_BAD_COUNT 4'd4
`define BFT_ST_DUP_TAG 4'd5
`define BFT_ST_WRITE_PROTECT 4'd6
`define BFT_ST_FATAL 4'd7
// A command that leaves translation without its answer; a working block never reports it
`define BFT_ST_NOT_READY 4'd8

// Read unit outcome
`define BFT_RU_NAND 4'd0
`define BFT_RU_HIT 4'd1
`define BFT_RU_ZERO 4'd2
`define BFT_RU_MEDIA 4'd3

// ---------------------------------------------------------------------------
// Config operation descriptor (s_cfg) and its completion
// ---------------------------------------------------------------------------
`define BFT_CFGD_W 128
`define BFT_CFGD_OP 7:0
`define BFT_CFGD_SEQ 23:8
`define BFT_CFGD_NS 28:24
`define BFT_CFGD_ARG0 63:32
`define BFT_CFGD_ARG1 95:64
`define BFT_CFGD_ARG2 127:96

`define BFT_CFGOP_NS_CREATE 8'd1
`define BFT_CFGOP_NS_RESIZE 8'd2
`define BFT_CFGOP_NS_DELETE 8'd3
`define BFT_CFGOP_GC_TUNE 8'd4
`define BFT_CFGOP_DIE_RETIRE 8'd5
`define BFT_CFGOP_STREAM_MAP 8'd6
`define BFT_CFGOP_CHECKPOINT 8'd7
`define BFT_CFGOP_REPLAY 8'd8

`define BFT_CFGC_W 64
`define BFT_CFGC_SEQ 15:0
`define BFT_CFGC_OP 23:16
`define BFT_CFGC_STATUS 27:24
`define BFT_CFGC_SECOND 28
`define BFT_CFGC_INFO 63:32

`define BFT_CFGS_OK 4'd0
`define BFT_CFGS_BAD_OP 4'd1
`define BFT_CFGS_BAD_ARG 4'd2
`define BFT_CFGS_NO_CAPACITY 4'd3
`define BFT_CFGS_UNSUPPORTED 4'd4
`define BFT_CFGS_BAD_STATE 4'd5
`define BFT_CFGS_FATAL 4'd6
`define BFT_CFGS_BUSY 4'd7

// Config record of a finished namespace unmap; never accepted on s_cfg
`define BFT_CFGOP_UNMAPPED 8'd9

// Config snapshot and load addresses past the extent table
`define BFT_CSNAP_UNMAP 12'd2080
`define BFT_CSNAP_GC 12'd2112
`define BFT_CSNAP_RETIRED 12'd2113

// GC_TUNE reset values, in superblocks
`define BFT_GC_LOW_RESET 8'd8
`define BFT_GC_HIGH_RESET 8'd12
`define BFT_GC_RESERVE_RESET 8'd3

// ---------------------------------------------------------------------------
// NAND command beats (m_nand) and status (s_nstat)
// ---------------------------------------------------------------------------
`define BFT_NB_W 64
`define BFT_NB_KIND 63:60
`define BFT_NB_PMASK 59:56
`define BFT_NB_OPID 47:32
`define BFT_NB_PUA 31:0
`define BFT_NB_REFKIND 59
`define BFT_NB_LAST 58
`define BFT_NB_REF 31:0

`define BFT_NK_READ 4'd1
`define BFT_NK_PROGRAM 4'd2
`define BFT_NK_ERASE 4'd3
`define BFT_NK_SUSPEND 4'd4
`define BFT_NK_RESUME 4'd5
`define BFT_NK_DATA 4'd8

`define BFT_REF_HANDLE 1'b0
`define BFT_REF_DDR 1'b1

`define BFT_NST_W 32
`define BFT_NST_OPID 15:0
`define BFT_NST_STATUS 19:16
`define BFT_NST_DIE 25:20
`define BFT_NST_PLANE 27:26

`define BFT_NSTS_OK 4'd0
`define BFT_NSTS_PROGRAM_FAIL 4'd1
`define BFT_NSTS_ERASE_FAIL 4'd2
`define BFT_NSTS_UNCORRECTABLE 4'd3
`define BFT_NSTS_ERASED 4'd4
// scheduler-internal: a program to a fenced block, dropped before NAND
`define BFT_NSTS_ABORT 4'd15

// Op id: class in the top bits, owner index below
`define BFT_OPID_W 16
`define BFT_OPID_CLASS 15:13
`define BFT_OPID_INDEX 12:0
`define BFT_OIC_HOST_READ 3'd0
`define BFT_OIC_PROGRAM 3'd1
`define BFT_OIC_ERASE 3'd2
`define BFT_OIC_GC_READ 3'd3
`define BFT_OIC_JRNL 3'd4
`define BFT_OIC_CTRL 3'd7

// ---------------------------------------------------------------------------
// Map cache operations
// ---------------------------------------------------------------------------
`define BFT_MOP_W 4
`define BFT_MOP_LOOKUP 4'd0
`define BFT_MOP_UPDATE 4'd1
`define BFT_MOP_CAS 4'd2
`define BFT_MOP_UNMAP 4'd3
`define BFT_MOP_CLEAN 4'd4
`define BFT_MOP_COPY 4'd5
`define BFT_MOP_RAW_WRITE 4'd6
`define BFT_MOP_CLEAN_ALL 4'd7
`define BFT_MOP_INVAL_ALL 4'd8
`define BFT_MOP_GC_LOOKUP 4'd9
`define BFT_MOP_GC_CAS 4'd10

// Map cache clients, in result-stream client id order
`define BFT_MCL_W 3
`define BFT_MCL_HOST 3'd0
`define BFT_MCL_WBUF 3'd1
`define BFT_MCL_TRIM 3'd2
`define BFT_MCL_JRNL 3'd3
`define BFT_MCL_GC 3'd4
`define BFT_MCL_CSR 3'd5

`define BFT_MCTX_W 24
`define BFT_SEG_ENTRIES 64
`define BFT_SEG_SHIFT 6
`define BFT_SEG_W 25
`define BFT_ROW_ENTRIES 8
`define BFT_ROW_W 256

// ---------------------------------------------------------------------------
// Journal records (64 bits)
// ---------------------------------------------------------------------------
`define BFT_REC_W 64
`define BFT_REC_MAPSET 63
`define BFT_REC_GMI 62:32
`define BFT_REC_VALUE 31:0
`define BFT_REC_TYPE 62:58
`define BFT_REC_SEG 57:33
`define BFT_REC_FIRST 11:6
`define BFT_REC_LAST 5:0
`define BFT_REC_SB 9:0
`define BFT_REC_ARG 57:10

`define BFT_RT_PAD 5'd0
`define BFT_RT_TRIM 5'd1
`define BFT_RT_SB_OPEN 5'd2
`define BFT_RT_SB_CLOSE 5'd3
`define BFT_RT_SB_ERASE 5'd4
`define BFT_RT_BAD_BLOCK 5'd5
`define BFT_RT_CONFIG 5'd6
`define BFT_RT_NEXT_MAP_SB 5'd7
`define BFT_RT_CKPT_START 5'd8
`define BFT_RT_SUMMARY_SET 5'd9

`define BFT_JRNL_MAGIC 32'h4A52_4E4C
`define BFT_JRNL_RECS 510

// ---------------------------------------------------------------------------
// Internal DDR client port
// ---------------------------------------------------------------------------
`define BFT_DDR_ADDR_W 40
`define BFT_DDR_DATA_W 256
`define BFT_DDR_STRB_W 32
`define BFT_DDR_LEN_W 8
`define BFT_AXI_ID_W 4

// ---------------------------------------------------------------------------
// Event pulses counted by bft_csr
// ---------------------------------------------------------------------------
`define BFT_CMD_EVT_W 8
`define BFT_CEV_READ 0
`define BFT_CEV_WRITE 1
`define BFT_CEV_TRIM 2
`define BFT_CEV_FLUSH 3
`define BFT_CEV_UNIT_READ 4
`define BFT_CEV_UNIT_WRITTEN 5
`define BFT_CEV_ERROR 6
`define BFT_CEV_DUP_TAG 7

`define BFT_MAPC_EVT_W 4
`define BFT_MEV_HIT 0
`define BFT_MEV_MISS 1
`define BFT_MEV_WRITEBACK 2
`define BFT_MEV_AXI_ERROR 3

`define BFT_SCHED_EVT_W 4
`define BFT_SEV_READ 0
`define BFT_SEV_PROGRAM 1
`define BFT_SEV_ERASE 2
`define BFT_SEV_SUSPEND 3

`define BFT_ALLOC_EVT_W 4
`define BFT_AEV_PROGRAM_FAIL 0
`define BFT_AEV_PAD_UNIT 1
`define BFT_AEV_SB_OPEN 2
`define BFT_AEV_SB_CLOSE 3

`define BFT_JRNL_EVT_W 6
`define BFT_JEV_UNIT 0
`define BFT_JEV_RECORD 1
`define BFT_JEV_CKPT_DONE 2
`define BFT_JEV_REPLAY_DONE 3
`define BFT_JEV_SUMMARY 4
`define BFT_JEV_SUMMARY_RETRY 5

`define BFT_SBT_EVT_W 5
`define BFT_BEV_ERASE_FAIL 0
`define BFT_BEV_SB_FREED 1
`define BFT_BEV_ERASE_DONE 2
`define BFT_BEV_BAD_MARK 3
`define BFT_BEV_SB_RETIRED 4

// Superblock-table count operations (wcnt_op) and take classes (take_class)
`define BFT_WCO_W 3
`define BFT_WCO_INC 3'd0
`define BFT_WCO_DEC 3'd1
`define BFT_WCO_FLIP 3'd2
`define BFT_WCO_LAND 3'd3
`define BFT_WCO_MISS 3'd4
`define BFT_TKC_W 2
`define BFT_TKC_HOST 2'd0
`define BFT_TKC_GC 2'd1
`define BFT_TKC_MJ 2'd2

`define BFT_TRIM_EVT_W 2
`define BFT_TEV_SEGMENT 0
`define BFT_TEV_DONE 1

`define BFT_CFG_EVT_W 2
`define BFT_FEV_COMMIT 0
`define BFT_FEV_UNMAP_DONE 1

`define BFT_WBUF_EVT_W 2
`define BFT_WEV_FLIP_OK 0
`define BFT_WEV_FLIP_DEAD 1

`define BFT_GC_EVT_W 7
`define BFT_GEV_VICTIM 0
`define BFT_GEV_RELOCATED 1
`define BFT_GEV_CAS_FAIL 2
`define BFT_GEV_LOST 3
`define BFT_GEV_PACE_STALL 4
`define BFT_GEV_ERASE 5
`define BFT_GEV_SUM_SCAN 6

`define BFT_WL_EVT_W 5
`define BFT_LEV_WL_MOVE 0
`define BFT_LEV_GROWN_BAD 1
`define BFT_LEV_DRAIN_UNIT 2
`define BFT_LEV_SB_RETIRED 3
`define BFT_LEV_DRAIN_DONE 4

// Program group class at bft_sched
`define BFT_PCLS_W 2
`define BFT_PCLS_HOST 2'd0
`define BFT_PCLS_GC 2'd1
`define BFT_PCLS_MJ 2'd2

`endif
