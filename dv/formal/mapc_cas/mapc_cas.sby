[tasks]
prove
cover

[options]
prove: mode bmc
prove: depth 8
cover: mode cover
cover: depth 8

[engines]
smtbmc yices

[script]
read_slang -I . bft_formal_ram_1p.v bft_mapc_data.v bft_formal_mapc_cas.sv --top bft_formal_mapc_cas
prep -top bft_formal_mapc_cas
memory_map bft_mapc_data/t:$mem_v2 r:SIZE<=4 %i
memory_map bft_formal_mapc_cas/t:$mem_v2

[files]
../../../rtl/include/bft_defs.vh
../../../rtl/mapc/bft_mapc_defs.vh
bft_formal_ram_1p.v
../../../rtl/mapc/bft_mapc_data.v
bft_formal_mapc_cas.sv
