+incdir+rtl
+incdir+rtl/decim
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_ctx_pipe.v
rtl/common/ipk_mailbox.v
rtl/ingress/ipk_log2.v
rtl/ingress/ipk_exp2.v
rtl/common/ipk_lane_row.v
rtl/ingress/ipk_agc_meter.v
rtl/ingress/ipk_ingress_scale.v
rtl/ingress/ipk_ingress.v
dv/sva/ipk_ctx_pipe_sva.sv
dv/unit/decimator/smp_checker.sv
dv/sva/ipk_lane_row_sva.sv
dv/sva/ipk_ingress_sva.sv
