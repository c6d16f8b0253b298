// Map cache internal widths, fields and codes
`ifndef BFT_MAPC_DEFS_VH
`define BFT_MAPC_DEFS_VH

// Geometry of the cache
`define BFT_MAPC_SETS 128
`define BFT_MAPC_SET_W 7
`define BFT_MAPC_WAYS 8
`define BFT_MAPC_WAY_W 3
`define BFT_MAPC_LINES 1024
`define BFT_MAPC_TAG_W 18
`define BFT_MAPC_TAGWORD_W 144
`define BFT_MAPC_ROWSEL_W 3
`define BFT_MAPC_AROW_W 13
`define BFT_MAPC_BANKS 8
`define BFT_MAPC_BANK_DEPTH 1024
`define BFT_MAPC_BANK_ADDR_W 10
`define BFT_MAPC_RB_ENTRIES 4

// Miss handling
`define BFT_MAPC_MSHRS 32
`define BFT_MAPC_MSHR_W 5
`define BFT_MAPC_POOL 64
`define BFT_MAPC_POOL_W 6
`define BFT_MAPC_CNT_W 7
`define BFT_MAPC_HOLD_W 5
`define BFT_MAPC_MROW_W 8
`define BFT_MAPC_MBUF_BANKS 4
`define BFT_MAPC_MBUF_DEPTH 64
`define BFT_MAPC_WBT 16
`define BFT_MAPC_WBT_W 4

// Write credits
`define BFT_MAPC_WBEATS 16
`define BFT_MAPC_WBURSTS 16
`define BFT_MAPC_CRED_W 5

// Operation bundle {client, op, gmi, value, expect, ctx}
`define BFT_MAPC_OPB_W 126
`define BFT_MAPC_OPB_CTX 23:0
`define BFT_MAPC_OPB_EXPECT 55:24
`define BFT_MAPC_OPB_VALUE 87:56
`define BFT_MAPC_OPB_GMI 118:88
`define BFT_MAPC_OPB_SEG 118:94
`define BFT_MAPC_OPB_SET 100:94
`define BFT_MAPC_OPB_TAG 118:101
`define BFT_MAPC_OPB_ROW 93:91
`define BFT_MAPC_OPB_ENTRY 90:88
`define BFT_MAPC_OPB_FIRST 93:88
`define BFT_MAPC_OPB_LAST 61:56
`define BFT_MAPC_OPB_STAGE 83:56
`define BFT_MAPC_OPB_PAGESEG 97:94
`define BFT_MAPC_OPB_OP 122:119
`define BFT_MAPC_OPB_CLIENT 125:123

// Front-end sources
`define BFT_MAPC_SRC_W 3
`define BFT_MAPC_SRC_CLIENT 3'd0
`define BFT_MAPC_SRC_REPLAY 3'd1
`define BFT_MAPC_SRC_DONE 3'd3
`define BFT_MAPC_SRC_WALK 3'd4
`define BFT_MAPC_SRC_FILL 3'd5
`define BFT_MAPC_SRC_FREE 3'd6

// Pass kinds after the way compare
`define BFT_MAPC_PK_W 3
`define BFT_MAPC_PK_OP 3'd0
`define BFT_MAPC_PK_UNMAP 3'd1
`define BFT_MAPC_PK_WB 3'd2
`define BFT_MAPC_PK_COPY 3'd3
`define BFT_MAPC_PK_RESULT 3'd5

// Row source of a pass
`define BFT_MAPC_RS_W 2
`define BFT_MAPC_RS_NONE 2'd0
`define BFT_MAPC_RS_ARRAY 2'd1
`define BFT_MAPC_RS_MBUF 2'd2

// Action on a write response
`define BFT_MAPC_BK_W 3
`define BFT_MAPC_BK_EVICT 3'd0
`define BFT_MAPC_BK_NA 3'd1
`define BFT_MAPC_BK_CLEAN 3'd2
`define BFT_MAPC_BK_WALK 3'd3
`define BFT_MAPC_BK_COPY 3'd4

// MSHR modes
`define BFT_MAPC_MM_W 3
`define BFT_MAPC_MM_WAIT 3'd0
`define BFT_MAPC_MM_FILL_FETCH 3'd1
`define BFT_MAPC_MM_FILL_READY 3'd2
`define BFT_MAPC_MM_FILL_PIPE 3'd3
`define BFT_MAPC_MM_FILLED 3'd4
`define BFT_MAPC_MM_NA_FETCH 3'd5
`define BFT_MAPC_MM_NA_READY 3'd6

`endif
