rtl/fsync/ipk_frame_sync_recip.v
rtl/fsync/ipk_frame_sync_cordic.v
rtl/fsync/ipk_frame_sync_search.v
rtl/fsync/ipk_frame_sync_eval.v
rtl/fsync/ipk_frame_sync.v
