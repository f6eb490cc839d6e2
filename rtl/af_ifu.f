+incdir+rtl/include
rtl/af_ram_rf_64x64.v
rtl/af_ram_sp_64x256.v
rtl/af_ram_sp_256x256.v
rtl/af_ram_sp_256x32.v
rtl/af_ram_sp_128x64.v
rtl/af_ram_rf_32x46.v
rtl/af_btb.v
rtl/af_itt.v
rtl/af_regs.v
rtl/af_tage_bank.v
rtl/af_tage.v
rtl/af_ras.v
rtl/af_l0_btb.v
rtl/af_bpu_p2.v
rtl/af_bpu_train.v
rtl/af_bpu.v
rtl/af_ftq_updq.v
rtl/af_ftq.v
rtl/af_fetch.v
rtl/af_icache_miss.v
rtl/af_icache_pf.v
rtl/af_icache_fill.v
rtl/af_icache_array.v
rtl/af_icache_out.v
rtl/af_icache.v
rtl/af_predecode.v
rtl/af_rvc_expand.v
rtl/af_decode_lane.v
rtl/af_fuse.v
rtl/af_decode.v
rtl/af_uop_queue_align.v
rtl/af_uop_queue_lanes.v
rtl/af_uop_queue_store.v
rtl/af_uop_queue.v
rtl/af_uc_array.v
rtl/af_uc_fill.v
rtl/af_uc_lookup.v
rtl/af_uc_out.v
rtl/af_uc_replace.v
rtl/af_uc_escape.v
rtl/af_uop_cache.v
rtl/af_ifu.v
