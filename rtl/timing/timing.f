rtl/timing/ipk_timing_tnom.v
rtl/timing/ipk_farrow.v
rtl/timing/ipk_timing_front.v
rtl/timing/ipk_timing_back.v
