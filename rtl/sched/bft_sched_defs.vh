// Scheduler-local codes: die queue lists, dispatch kinds and queue payload fields
`ifndef BFT_SCHED_DEFS_VH
`define BFT_SCHED_DEFS_VH

// Lists of a die queue; dispatch kinds 0 to 4 name the list they take from
`define BFT_SQ_KIND_W 3
`define BFT_SQ_READ 3'd0
`define BFT_SQ_HOST 3'd1
`define BFT_SQ_GC 3'd2
`define BFT_SQ_MJ 3'd3
`define BFT_SQ_ERASE 3'd4
`define BFT_SQ_SUSPEND 3'd5
`define BFT_SQ_RESUME 3'd6

// Die queue sizes
`define BFT_SQ_SLOTS 16
`define BFT_SQ_SLOT_W 4
`define BFT_SQ_READ_MAX 12
`define BFT_SQ_HG_MAX 10

// Queue entry payload
`define BFT_SQP_W 86
`define BFT_SQP_PUA 31:0
`define BFT_SQP_REF 63:32
// open superblock context of a group program, above its group in the reference
`define BFT_SQP_OSB 42:40
`define BFT_SQP_OPID 79:64
`define BFT_SQP_PMASK 83:80
`define BFT_SQP_REFKIND 84
`define BFT_SQP_GROUP 85

`endif
