[options]
mode bmc
depth 24

[engines]
smtbmc yices

[script]
read_slang -I. bft_fifo.v bft_ffs.v bft_ram_1r1w.v bft_cfg_tables.v bft_cfg_clean.v bft_cfg_snap.v bft_cfg_unmap.v bft_cfg_extents.v bft_cfg_cpl.v bft_cfg.v gate.v miter.sv --top miter
prep -top miter
memory_map
opt_clean
setundef -zero -init

[files]
bft_defs.vh
bft_fifo.v
bft_ffs.v
bft_ram_1r1w.v
bft_cfg_tables.v
bft_cfg_clean.v
bft_cfg_snap.v
bft_cfg_unmap.v
bft_cfg_extents.v
bft_cfg_cpl.v
bft_cfg.v
gate.v
miter.sv
