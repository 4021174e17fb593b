# Slow-corner timing of the synthesized tile, data pins only

set nldm $::env(FLOW_HOME)/platforms/asap7/lib/NLDM
foreach lib {AO_RVT_SS_nldm_211120.lib.gz INVBUF_RVT_SS_nldm_220122.lib.gz
             OA_RVT_SS_nldm_211120.lib.gz SEQ_RVT_SS_nldm_220123.lib
             SIMPLE_RVT_SS_nldm_211120.lib.gz} {
  read_liberty $nldm/asap7sc7p5t_$lib
}
foreach macro {fakeregfile_32x46 fakeregfile_64x64 fakeregfile_128x64} {
  read_liberty $nldm/$macro.lib
}

read_verilog $::env(NETLIST)
link_design bn_tile
read_sdc $::env(SDC)

# Resets are not buffered before placement, so their paths are left out here
set_false_path -from [get_ports {por_n rst_link_n rst_n}]

# Ten worst endpoints, then the worst path in full
report_checks -path_delay max -group_path_count 10 -endpoint_path_count 1 -format end -digits 1
report_checks -path_delay max -fields {slew capacitance fanout} -digits 1
report_wns
report_tns
puts BN_STA_DONE
