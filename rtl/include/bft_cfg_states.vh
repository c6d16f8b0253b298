// Operation states and namespace change kinds of the config unit
`ifndef BFT_CFG_STATES_VH
`define BFT_CFG_STATES_VH

`define BFT_CFG_ST_W 6

`define BFT_CFG_ST_IDLE 6'd0
`define BFT_CFG_ST_LOAD 6'd1
`define BFT_CFG_ST_DECODE 6'd2
`define BFT_CFG_ST_CHECK 6'd3
`define BFT_CFG_ST_SYNC 6'd4
`define BFT_CFG_ST_FIND 6'd5
`define BFT_CFG_ST_FIND_WAIT 6'd6
`define BFT_CFG_ST_DRAIN 6'd7
`define BFT_CFG_ST_CLEAN 6'd8
`define BFT_CFG_ST_BUILD 6'd9
`define BFT_CFG_ST_COMMIT 6'd10
`define BFT_CFG_ST_TARGET 6'd11
`define BFT_CFG_ST_DURABLE 6'd12
`define BFT_CFG_ST_CKPT_REQ 6'd13
`define BFT_CFG_ST_CKPT_START 6'd14
`define BFT_CFG_ST_RPL_REQ 6'd15
`define BFT_CFG_ST_RPL_WAIT 6'd16
`define BFT_CFG_ST_DONE 6'd17
`define BFT_CFG_ST_GROW 6'd18
`define BFT_CFG_ST_MOVE 6'd19
`define BFT_CFG_ST_MOVE_END 6'd20
`define BFT_CFG_ST_OLD_READ 6'd21
`define BFT_CFG_ST_OLD_DATA 6'd22
`define BFT_CFG_ST_OLD_TAKE 6'd23
`define BFT_CFG_ST_REL_START 6'd24
`define BFT_CFG_ST_REL_REC 6'd25
`define BFT_CFG_ST_REL_TARGET 6'd26
`define BFT_CFG_ST_REL_DURABLE 6'd27
`define BFT_CFG_ST_REL_FREE 6'd28
`define BFT_CFG_ST_REL_FREE_END 6'd29
`define BFT_CFG_ST_REL_BUILD 6'd30
`define BFT_CFG_ST_REL_DONE 6'd31
`define BFT_CFG_ST_CLD 6'd32
`define BFT_CFG_ST_CLD_DONE 6'd33
`define BFT_CFG_ST_PACK_NS 6'd34
`define BFT_CFG_ST_PACK_COPY 6'd35
`define BFT_CFG_ST_PACK_END 6'd36
`define BFT_CFG_ST_COPYBACK 6'd37
`define BFT_CFG_ST_COPYBACK_END 6'd38
`define BFT_CFG_ST_RET_CHECK 6'd39
`define BFT_CFG_ST_RET_WAIT 6'd40
`define BFT_CFG_ST_CAP 6'd41
`define BFT_CFG_ST_CAP_WAIT 6'd42

`define BFT_CFG_K_NONE 3'd0
`define BFT_CFG_K_CREATE 3'd1
`define BFT_CFG_K_GROW 3'd2
`define BFT_CFG_K_SHRINK 3'd3
`define BFT_CFG_K_DELETE 3'd4

`endif
