+incdir+rtl
+incdir+rtl/decim
-f rtl/common/common.f
-f rtl/ingress/ingress.f
-f rtl/decim/decim.f
-f rtl/timing/timing.f
-f rtl/carrier/carrier.f
-f rtl/mfilt/mfilt.f
-f rtl/fsync/fsync.f
-f rtl/demap/demap.f
-f rtl/output/output.f
-f rtl/ctrl/ctrl.f
rtl/ipk_demod.v
