+incdir+rtl/include
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
rtl/common/dn_rr_arb.v
rtl/common/dn_bitmap_find.v
rtl/cqe/dn_cqe_table.v
rtl/cqe/dn_cqe_write.v
rtl/cqe/dn_cqe_event.v
rtl/cqe/dn_cqe_error.v
rtl/cqe/dn_cqe.v
dv/checkers/dn_bitmap_find_chk.sv
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_rr_arb_chk.sv
dv/checkers/dn_cqe_chk.sv
dv/unit/cqe/tb.sv
