rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
rtl/common/dn_cell_alloc.v
rtl/common/dn_park.v
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_fifo_chk.sv
dv/checkers/dn_cell_alloc_chk.sv
dv/checkers/dn_park_chk.sv
dv/unit/common_park/tb.sv
