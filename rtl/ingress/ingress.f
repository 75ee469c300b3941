rtl/ingress/ipk_log2.v
rtl/ingress/ipk_exp2.v
rtl/ingress/ipk_agc_meter.v
rtl/ingress/ipk_ingress_scale.v
rtl/ingress/ipk_ingress.v
