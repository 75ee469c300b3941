rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_ctx_pipe.v
rtl/common/ipk_cfg_store.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/carrier/ipk_carrier_back_square.v
rtl/carrier/ipk_carrier_back_cross.v
rtl/carrier/ipk_carrier_back_phase_det.v
rtl/carrier/ipk_carrier_back_gain.v
rtl/common/ipk_lane_row.v
rtl/carrier/ipk_carrier_back_mailbox.v
rtl/carrier/ipk_carrier_back.v
dv/sva/ipk_lane_row_sva.sv
dv/sva/ipk_carrier_back_sva.sv
