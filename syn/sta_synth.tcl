# Post-synthesis timing of ipk_demod at the slow and fast corners

set platform $env(FLOW_HOME)/platforms/asap7
set netlist $env(IPK_NETLIST)
set sdc $env(IPK_SDC)
set cell_libs {AO_RVT_%s_nldm_211120.lib.gz INVBUF_RVT_%s_nldm_220122.lib.gz OA_RVT_%s_nldm_211120.lib.gz
  SIMPLE_RVT_%s_nldm_211120.lib.gz SEQ_RVT_%s_nldm_220123.lib}

define_corners WC BC
foreach corner {WC BC} tag {SS FF} {
  foreach lib $cell_libs {
    read_liberty -corner $corner $platform/lib/NLDM/asap7sc7p5t_[format $lib $tag]
  }
  read_liberty -corner $corner $platform/lib/NLDM/fakeregfile_64x64.lib
  read_liberty -corner $corner $platform/lib/NLDM/fakeregfile_128x64.lib
}
read_verilog $netlist
link_design ipk_demod
read_sdc $sdc

# Report data paths only, because resets are not buffered before placement
set_false_path -from [get_ports rst_n]
report_checks -corner WC -path_delay max -group_path_count 5 -format end
report_checks -corner WC -path_delay max -fields {slew cap} -digits 1
report_checks -corner BC -path_delay min -digits 1
puts "setup at the slow corner:"
report_checks -corner WC -path_delay max -format slack_only -digits 1
puts "hold at the fast corner, before clock tree and hold repair:"
report_checks -corner BC -path_delay min -format slack_only -digits 1
