-f rtl/dn_rnic.f
dv/checkers/dn_bitmap_find_chk.sv
dv/checkers/dn_build_chk.sv
dv/checkers/dn_cell_alloc_chk.sv
dv/checkers/dn_dma_chk.sv
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_icrc_chk.sv
dv/checkers/dn_park_chk.sv
dv/checkers/dn_pbuf_chk.sv
dv/checkers/dn_qpc_chk.sv
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_ram_sp_chk.sv
dv/checkers/dn_resp_chk.sv
dv/checkers/dn_rr_arb_chk.sv
dv/checkers/dn_rxp_chk.sv
dv/checkers/dn_skid_chk.sv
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
dv/tests/top_late_ack/tb.sv
