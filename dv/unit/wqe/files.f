+incdir+rtl/include
dv/tb/dn_tb_pkg.sv
rtl/common/dn_fifo.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_rf_tile.v
rtl/wqe/dn_wqe_queue.v
rtl/wqe/dn_wqe_fetch.v
rtl/wqe/dn_wqe_index.v
rtl/wqe/dn_wqe.v
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_wqe_chk.sv
dv/unit/wqe/tb.sv
