dv/tb/dn_pcap.c
dv/tb/dn_tb_pkg.sv
dv/tb/dn_roce_pkg.sv
dv/tb/dn_mac_tx_sink.sv
dv/tb/dn_mac_rx_source.sv
dv/tb/dn_link_channel.sv
dv/tb/dn_link.sv
dv/unit/bfm_link/tb.sv
