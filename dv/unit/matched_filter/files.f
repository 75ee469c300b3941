+incdir+rtl
rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_cfg_store.v
rtl/common/ipk_ctx_pipe.v
rtl/common/ipk_mailbox.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/ingress/ipk_log2.v
rtl/ingress/ipk_exp2.v
rtl/mfilt/ipk_symbol_gain.v
rtl/mfilt/ipk_rrc_fold.v
rtl/mfilt/ipk_rrc_rail.v
rtl/mfilt/ipk_rrc_filter.v
rtl/mfilt/ipk_matched_filter.v
dv/sva/ipk_matched_filter_sva.sv
