rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_ctx_pipe.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
dv/sva/ipk_ctx_pipe_sva.sv
dv/unit/ctx_pipe/ctx_pipe_harness.sv
