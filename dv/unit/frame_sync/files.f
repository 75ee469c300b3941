rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_cfg_store.v
rtl/common/ipk_ctx_pipe.v
rtl/common/ipk_mailbox.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
-f rtl/fsync/fsync.f
dv/sva/ipk_frame_sync_sva.sv
dv/sva/ipk_frame_sync_slip_sva.sv
dv/sva/ipk_frame_sync_realign_sva.sv
dv/sva/ipk_frame_sync_handover_sva.sv
