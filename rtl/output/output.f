rtl/output/ipk_output_arbiter.v
rtl/output/ipk_output_drops.v
rtl/output/ipk_output.v
