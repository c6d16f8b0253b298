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

// Table entry, one 64-bit row per superblock
`define BFT_SBE_W 64
`define BFT_SBE_VCOUNT 19:0
`define BFT_SBE_STATE 23:20
`define BFT_SBE_UNCLEAN 24
`define BFT_SBE_ECOUNT 47:32
`define BFT_SBE_CLOSE 63:48

// Table pipeline operations
`define BFT_STO_W 3
`define BFT_STO_INC 3'd0
`define BFT_STO_DEC 3'd1
`define BFT_STO_CLOSE 3'd2
`define BFT_STO_TAKE 3'd3
`define BFT_STO_ERASED 3'd4
`define BFT_STO_RETIRE 3'd5
`define BFT_STO_READ 3'd6

`endif
