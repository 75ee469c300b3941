rtl/fsync/ipk_frame_sync_recip.v
rtl/fsync/ipk_frame_sync_cordic.v
rtl/fsync/ipk_frame_sync_search.v
rtl/fsync/ipk_frame_sync_pairs.v
rtl/fsync/ipk_frame_sync_eval.v
rtl/fsync/ipk_frame_sync_config.v
rtl/fsync/ipk_frame_sync_window.v
rtl/fsync/ipk_frame_sync_lock.v
rtl/fsync/ipk_frame_sync_realign.v
rtl/fsync/ipk_frame_sync_confirm.v
rtl/fsync/ipk_frame_sync_apply.v
rtl/fsync/ipk_frame_sync_frame_rom.v
rtl/fsync/ipk_frame_sync_refine.v
rtl/fsync/ipk_frame_sync_bound.v
rtl/fsync/ipk_frame_sync_step.v
rtl/fsync/ipk_frame_sync_handover.v
rtl/fsync/ipk_frame_sync_rings.v
rtl/fsync/ipk_frame_sync_release.v
rtl/fsync/ipk_frame_sync_core.v
rtl/fsync/ipk_frame_sync.v
