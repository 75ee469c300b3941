+incdir+rtl
rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_ctx_pipe.v
rtl/common/ipk_mailbox.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/common/ipk_lane_row.v
rtl/carrier/ipk_carrier_back_mailbox.v
dv/sva/ipk_lane_row_sva.sv
dv/sva/ipk_carrier_back_sva.sv
