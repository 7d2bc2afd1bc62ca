-f rtl/dn_rnic.f
-f dv/checkers/checkers.f
dv/tb/dn_pcap.c
dv/tb/dn_tb_pkg.sv
dv/tb/dn_roce_pkg.sv
dv/tb/dn_axi_mem.sv
dv/tb/dn_axil_master.sv
dv/tb/dn_mac_tx_sink.sv
dv/tb/dn_mac_rx_source.sv
dv/tb/dn_link_channel.sv
dv/tb/dn_link.sv
dv/model/dn_model_pkg.sv
dv/model/dn_board_pkg.sv
dv/tests/common/dn_side.sv
dv/tests/common/dn_harness.sv
dv/tests/common/dn_error_burst.sv
dv/tests/top_error_burst_rkey_one_region/tb.sv
