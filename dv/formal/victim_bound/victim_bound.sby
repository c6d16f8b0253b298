[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -I . bft_fifo_ram.v bft_fifo.v bft_ffs.v bft_formal_ram_1r1w.v bft_formal_ram_1p.v bft_sbt_table.v bft_sbt_vix.v bft_formal_victim_bound.sv --top bft_formal_victim_bound
prep -top bft_formal_victim_bound
setundef -init -zero
opt_dff
opt -fast
techmap t:$shiftx
setundef -anyseq

[files]
../../../rtl/include/bft_defs.vh
../../../rtl/sbt/bft_sbt_defs.vh
../../../rtl/sbt/bft_sbt_rank.vh
../../../rtl/common/bft_fifo_ram.v
../../../rtl/common/bft_fifo.v
../../../rtl/common/bft_ffs.v
bft_formal_ram_1r1w.v
bft_formal_ram_1p.v
../../../rtl/sbt/bft_sbt_table.v
../../../rtl/sbt/bft_sbt_vix.v
bft_formal_victim_bound.sv
