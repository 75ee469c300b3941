+incdir+rtl
rtl/demap/ipk_demap_cos_rom.v
rtl/demap/ipk_recip_rom.v
rtl/demap/ipk_recip.v
rtl/demap/ipk_demapper.v
