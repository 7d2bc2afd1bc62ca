rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
dv/checkers/dn_fifo_chk.sv
dv/unit/common_fifo/tb.sv
