+incdir+rtl/include
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
rtl/common/dn_bitmap_find.v
rtl/db/dn_db_sq.v
rtl/db/dn_db_rq.v
rtl/db/dn_db.v
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_bitmap_find_chk.sv
dv/checkers/dn_db_chk.sv
dv/unit/db/tb.sv
