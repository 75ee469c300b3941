+incdir+rtl
rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_cfg_store.v
rtl/common/ipk_ctx_pipe.v
rtl/common/ipk_mailbox.v
rtl/common/ipk_loop_ring.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/timing/ipk_timing_tnom.v
rtl/timing/ipk_farrow.v
rtl/timing/ipk_timing_front.v
rtl/timing/ipk_timing_back.v
dv/sva/ipk_timing_sva.sv
