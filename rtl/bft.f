+incdir+rtl/include
+incdir+rtl/cmd_in
+incdir+rtl/mapc
+incdir+rtl/sbt
+incdir+rtl/sched
rtl/common/bft_fifo.v
rtl/common/bft_fifo_ram.v
rtl/common/bft_skid.v
rtl/common/bft_rr_arb.v
rtl/common/bft_wrr_arb.v
rtl/common/bft_ffs.v
rtl/common/bft_sb_walk.v
rtl/common/bft_ram_1p.v
rtl/common/bft_ram_1r1w.v
rtl/jrnl/bft_jrnl_collect.v
rtl/jrnl/bft_jrnl_units.v
rtl/jrnl/bft_jrnl_reach.v
rtl/jrnl/bft_jrnl_rpl_roots.v
rtl/jrnl/bft_jrnl_rpl_load.v
rtl/jrnl/bft_jrnl_rpl_walk.v
rtl/jrnl/bft_jrnl_rpl_snap.v
rtl/jrnl/bft_jrnl_rpl_scan.v
rtl/jrnl/bft_jrnl_rpl_p2l.v
rtl/jrnl/bft_jrnl_replay.v
rtl/jrnl/bft_jrnl_restore.v
rtl/jrnl/bft_jrnl_ckpt_dirty.v
rtl/jrnl/bft_jrnl_ckpt_full.v
rtl/jrnl/bft_jrnl_reclaim.v
rtl/jrnl/bft_jrnl_ckpt_pages.v
rtl/jrnl/bft_jrnl_ckpt_ring.v
rtl/jrnl/bft_jrnl_ckpt_snap.v
rtl/jrnl/bft_jrnl_ckpt_root.v
rtl/jrnl/bft_jrnl_ckpt.v
rtl/jrnl/bft_jrnl_fill.v
rtl/jrnl/bft_jrnl_ddr_wr.v
rtl/jrnl/bft_jrnl_sumw.v
rtl/jrnl/bft_jrnl_sumw_seq.v
rtl/jrnl/bft_jrnl.v
rtl/cfg/bft_cfg_tables.v
rtl/cfg/bft_cfg_clean.v
rtl/cfg/bft_cfg_snap.v
rtl/cfg/bft_cfg_unmap.v
rtl/cfg/bft_cfg_extents.v
rtl/cfg/bft_cfg_cpl.v
rtl/cfg/bft_cfg_epoch.v
rtl/cfg/bft_cfg_walk.v
rtl/cfg/bft_cfg_ctl.v
rtl/cfg/bft_cfg_cap.v
rtl/cfg/bft_cfg.v
rtl/csr/bft_csr.v
rtl/trim/bft_trim_fence.v
rtl/trim/bft_trim.v
rtl/wbuf/bft_wbuf_free.v
rtl/wbuf/bft_wbuf_cnt.v
rtl/wbuf/bft_wbuf.v
rtl/alloc/bft_alloc_p2l.v
rtl/alloc/bft_alloc_open.v
rtl/alloc/bft_alloc_walk.v
rtl/alloc/bft_alloc_mj.v
rtl/alloc/bft_alloc_in.v
rtl/alloc/bft_alloc_issue.v
rtl/alloc/bft_alloc_trk.v
rtl/alloc/bft_alloc_geom.v
rtl/alloc/bft_alloc_look.v
rtl/alloc/bft_alloc_pad.v
rtl/alloc/bft_alloc_room.v
rtl/alloc/bft_alloc_ctx.v
rtl/alloc/bft_alloc_place.v
rtl/alloc/bft_alloc_start.v
rtl/alloc/bft_alloc.v
rtl/cmd_in/bft_cmd_queue.v
rtl/cmd_in/bft_cmd_trim.v
rtl/cmd_in/bft_cmd_flush.v
rtl/cmd_in/bft_cmd_tracker.v
rtl/cmd_in/bft_cmd_issue.v
rtl/cmd_in/bft_cmd_rpool.v
rtl/cmd_in/bft_cmd_cpl.v
rtl/cmd_in/bft_cmd_in.v
rtl/mapc/bft_mapc_tag.v
rtl/mapc/bft_mapc_mshr.v
rtl/mapc/bft_mapc_data.v
rtl/mapc/bft_mapc_axi.v
rtl/mapc/bft_mapc_line.v
rtl/mapc/bft_mapc_way.v
rtl/mapc/bft_mapc_walk.v
rtl/mapc/bft_mapc.v
rtl/ddr_arb/bft_ddr_arb.v
rtl/sched/bft_sched_dieq.v
rtl/sched/bft_sched_chan.v
rtl/sched/bft_sched_status.v
rtl/sched/bft_sched.v
rtl/sbt/bft_sbt_table.v
rtl/sbt/bft_sbt_bad.v
rtl/sbt/bft_sbt_erase.v
rtl/sbt/bft_sbt_pool.v
rtl/sbt/bft_sbt_vix.v
rtl/sbt/bft_sbt_badport.v
rtl/sbt/bft_sbt.v
rtl/gc/bft_gc_walk.v
rtl/gc/bft_gc_scan.v
rtl/gc/bft_gc_reloc.v
rtl/gc/bft_gc_pace.v
rtl/gc/bft_gc.v
rtl/wl/bft_wl_retire.v
rtl/wl/bft_wl.v
rtl/top/bft_top.v
