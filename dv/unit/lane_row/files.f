+incdir+rtl
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/common/ipk_ram_1r1w.v
rtl/common/ipk_lane_row.v
dv/sva/ipk_lane_row_sva.sv
