dv/tb/dn_pcap.c
dv/tb/dn_tb_pkg.sv
dv/tb/dn_roce_pkg.sv
dv/model/dn_model_pkg.sv
dv/model/dn_board_pkg.sv
dv/tests/model_loopback/tb.sv
