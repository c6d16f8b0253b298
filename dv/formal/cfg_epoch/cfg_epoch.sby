[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -I . bft_fifo.v bft_ffs.v bft_formal_ram_1r1w.v bft_cfg_tables.v bft_cfg_clean.v bft_cfg_snap.v bft_cfg_unmap.v bft_cfg_extents.v bft_cfg_cpl.v bft_cfg_epoch.v bft_cfg_walk.v bft_cfg_ctl.v bft_cfg_cap.v bft_cfg.v bft_formal_cfg_epoch_prop.sv bft_formal_cfg_epoch.sv --top bft_formal_cfg_epoch
prep -top bft_formal_cfg_epoch

[files]
../../../rtl/include/bft_defs.vh
../../../rtl/include/bft_cfg_states.vh
../../../rtl/common/bft_fifo.v
../../../rtl/common/bft_ffs.v
bft_formal_ram_1r1w.v
../../../rtl/cfg/bft_cfg_tables.v
../../../rtl/cfg/bft_cfg_clean.v
../../../rtl/cfg/bft_cfg_snap.v
../../../rtl/cfg/bft_cfg_unmap.v
../../../rtl/cfg/bft_cfg_extents.v
../../../rtl/cfg/bft_cfg_cpl.v
../../../rtl/cfg/bft_cfg_epoch.v
../../../rtl/cfg/bft_cfg_walk.v
../../../rtl/cfg/bft_cfg_ctl.v
../../../rtl/cfg/bft_cfg_cap.v
../../../rtl/cfg/bft_cfg.v
bft_formal_cfg_epoch_prop.sv
bft_formal_cfg_epoch.sv
