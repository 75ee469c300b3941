rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_ctx_pipe.v
rtl/common/ipk_mailbox.v
rtl/common/ipk_lane_row.v
rtl/common/ipk_cfg_store.v
rtl/common/ipk_loop_ring.v
