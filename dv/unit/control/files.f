+incdir+rtl
rtl/common/ipk_ram_1r1w.v
rtl/macros/fakeregfile_64x64.v
rtl/macros/fakeregfile_128x64.v
rtl/ctrl/ipk_restart_table.v
rtl/ctrl/ipk_control.v
dv/sva/ipk_control_sva.sv
