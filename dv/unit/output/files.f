+incdir+rtl
rtl/common/ipk_ram_1r1w.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/output/ipk_output_arbiter.v
rtl/output/ipk_output_drops.v
rtl/output/ipk_output.v
dv/sva/ipk_output_sva.sv
