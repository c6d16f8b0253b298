// Front-end internal formats: completion events and wait-queue entries
`ifndef BFT_CMD_IN_DEFS_VH
`define BFT_CMD_IN_DEFS_VH

// Completion event, one per record source request
`define BFT_CIN_EV_W 65
`define BFT_CIN_EV_KIND 64:62
`define BFT_CIN_EV_TAG 61:52
`define BFT_CIN_EV_UNIT 51:44
`define BFT_CIN_EV_STATUS 43:40
`define BFT_CIN_EV_HANDLE 39:8
`define BFT_CIN_EV_OPC 7:4
`define BFT_CIN_EV_GEN 3:2
`define BFT_CIN_EV_DUP 1
`define BFT_CIN_EV_COUNTED 0

`define BFT_CIN_EK_W 3
`define BFT_CIN_EK_UNIT_READ 3'd0
`define BFT_CIN_EK_UNIT_WRITE 3'd1
`define BFT_CIN_EK_RELEASE 3'd2
`define BFT_CIN_EK_DONE 3'd3

// Read wait-queue entry
`define BFT_CIN_RQ_W 92
`define BFT_CIN_Q_TAG 91:82
`define BFT_CIN_Q_GMI 81:51
`define BFT_CIN_Q_HI 50:40
`define BFT_CIN_Q_LAST 39:32
`define BFT_CIN_Q_BUF 31:0

// Write wait-queue entry adds stream and flush generation
`define BFT_CIN_WQ_W 98
`define BFT_CIN_Q_STREAM 97:94
`define BFT_CIN_Q_GEN 93:92

// Queue depths
`define BFT_CIN_QDEPTH 8
`define BFT_CIN_QCOUNT_W 4
`define BFT_CIN_ERRQ_DEPTH 8
`define BFT_CIN_RESQ_DEPTH 8
`define BFT_CIN_HSTQ_DEPTH 4
`define BFT_CIN_CPLQ_DEPTH 4

// Host map context
`define BFT_CIN_CTX_UPDATE 22
`define BFT_CIN_CTX_TAG 21:12
`define BFT_CIN_CTX_SLOT 11:0
`define BFT_CIN_CTX_POOL 9:0

// Flush pad repeat interval while a FLUSH waits
`define BFT_CIN_PAD_W 10

`endif
