rtl/carrier/ipk_cordic.v
rtl/carrier/ipk_carrier_front.v
rtl/carrier/ipk_carrier_back_square.v
rtl/carrier/ipk_carrier_back_cross.v
rtl/carrier/ipk_carrier_back_phase_det.v
rtl/carrier/ipk_carrier_back_gain.v
rtl/carrier/ipk_carrier_back_mailbox.v
rtl/carrier/ipk_carrier_back.v
