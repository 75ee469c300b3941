rtl/mfilt/ipk_symbol_gain.v
rtl/mfilt/ipk_rrc_fold.v
rtl/mfilt/ipk_rrc_rail.v
rtl/mfilt/ipk_rrc_filter.v
rtl/mfilt/ipk_matched_filter.v
