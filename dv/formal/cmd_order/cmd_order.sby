[options]
mode bmc
depth 10

[engines]
smtbmc yices

[script]
read_slang -I . bft_ram_1r1w.v bft_fifo_ram.v bft_fifo.v bft_cmd_tracker.v bft_cmd_queue.v bft_cmd_issue.v bft_cmd_flush.v bft_formal_cmd_order.sv --top bft_formal_cmd_order
prep -top bft_formal_cmd_order
setundef -init -zero
opt_dff
memory_map t:$mem_v2 r:SIZE<=64 %i
opt -fast

[files]
../../../rtl/include/bft_defs.vh
../../../rtl/cmd_in/bft_cmd_in_defs.vh
../../../rtl/common/bft_ram_1r1w.v
../../../rtl/common/bft_fifo_ram.v
../../../rtl/common/bft_fifo.v
../../../rtl/cmd_in/bft_cmd_tracker.v
../../../rtl/cmd_in/bft_cmd_queue.v
../../../rtl/cmd_in/bft_cmd_issue.v
../../../rtl/cmd_in/bft_cmd_flush.v
bft_formal_cmd_order.sv
