// Superblock-table codes: entry states, table entry fields and table pipeline operations
`ifndef BFT_SBT_DEFS_VH
`define BFT_SBT_DEFS_VH

// Superblock states
`define BFT_SBS_W 4
`define BFT_SBS_FREE 4'd0
`define BFT_SBS_ERASING 4'd1
`define BFT_SBS_OPEN 4'd2
`define BFT_SBS_CLOSED 4'd3
`define BFT_SBS_RESERVED 4'd4
`define BFT_SBS_RETIRED 4'd5
`define BFT_SBS_VICTIM 4'd6
`define BFT_SBS_MAPJ 4'd7

// Table entry, one 112-bit row per superblock; the count field has room for 22 bits
`define BFT_SBE_W 112
`define BFT_SBE_VCOUNT `BFT_VCOUNT_W-1:0
`define BFT_SBE_STATE 25:22
`define BFT_SBE_UNCLEAN 26
`define BFT_SBE_AGE 28:27
`define BFT_SBE_ECOUNT 47:32
`define BFT_SBE_CLOSE 63:48
`define BFT_SBE_PEND 76:64
`define BFT_SBE_SUM_OK 77
`define BFT_SBE_SUM_PUA 111:80
`define BFT_PEND_W 13

// Table pipeline operations
`define BFT_STO_W 4
`define BFT_STO_INC 4'd0
`define BFT_STO_DEC 4'd1
`define BFT_STO_CLOSE 4'd2
`define BFT_STO_TAKE 4'd3
`define BFT_STO_ERASED 4'd4
`define BFT_STO_RETIRE 4'd5
`define BFT_STO_READ 4'd6
`define BFT_STO_FLIP 4'd7
`define BFT_STO_LAND 4'd8
`define BFT_STO_MISS 4'd9
`define BFT_STO_ADD 4'd10
`define BFT_STO_LOAD 4'd11
`define BFT_STO_SWEEP 4'd12
`define BFT_STO_SELECT 4'd13
`define BFT_STO_GC_START 4'd14
`define BFT_STO_GC_FREE 4'd15

// Table operation argument: close time or load fields, summary, amount
`define BFT_STA_W 64
`define BFT_STA_TIME 15:0
`define BFT_STA_AMOUNT `BFT_VCOUNT_W-1:0
`define BFT_STA_ECOUNT 15:0
`define BFT_STA_STATE 19:16
`define BFT_STA_UNCLEAN 20
// a CLOSE that only returns a released VICTIM to CLOSED, keeping its close time and summary
`define BFT_STA_KEEP 30
// a CLOSE that only sets the summary address, if the row is CLOSED or VICTIM with that erase count
`define BFT_STA_SSET 29
`define BFT_STA_SUM_OK 31
`define BFT_STA_SUM_PUA 63:32

// Victim index: 128 count buckets by 4 age classes
`define BFT_VB_W 7
`define BFT_AGE_W 2
`define BFT_LOC_W 9
`define BFT_LOCS 512

`endif
