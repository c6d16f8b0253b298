[tasks]
slots
pool

[options]
slots: mode prove
slots: depth 1
pool: mode prove
pool: depth 2

[engines]
smtbmc yices

[script]
slots: read_slang -I . bft_ram_1r1w.v bft_fifo_ram.v bft_fifo.v bft_wbuf_free.v bft_formal_slot_owner.sv --top bft_formal_slot_owner
slots: prep -top bft_formal_slot_owner
slots: memory_map
pool: read_slang -I . bft_ffs.v bft_sbt_erase.v bft_sbt_pool.v bft_formal_pool_owner.sv --top bft_formal_pool_owner
pool: prep -top bft_formal_pool_owner
pool: setundef -init -zero
pool: opt_dff
pool: opt -fast

[files]
../../../rtl/include/bft_defs.vh
../../../rtl/sbt/bft_sbt_defs.vh
../../../rtl/common/bft_ram_1r1w.v
../../../rtl/common/bft_fifo_ram.v
../../../rtl/common/bft_fifo.v
../../../rtl/common/bft_ffs.v
../../../rtl/wbuf/bft_wbuf_free.v
../../../rtl/sbt/bft_sbt_erase.v
../../../rtl/sbt/bft_sbt_pool.v
bft_formal_slot_owner.sv
bft_formal_pool_owner.sv
