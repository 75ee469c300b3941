+incdir+rtl
+incdir+rtl/decim
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_ctx_pipe.v
rtl/decim/ipk_decim_stage.v
rtl/decim/ipk_decimator.v
dv/sva/ipk_ctx_pipe_sva.sv
dv/unit/decimator/smp_checker.sv
dv/sva/ipk_decimator_sva.sv
