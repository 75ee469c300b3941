rtl/decim/ipk_decim_stage.v
rtl/decim/ipk_decimator.v
