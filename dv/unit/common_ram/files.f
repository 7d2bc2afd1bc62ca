rtl/common/macros/fakeram7_128x64.v
rtl/common/macros/fakeram7_2048x39.v
rtl/common/macros/fakeram7_256x256.v
rtl/common/macros/fakeram7_256x32.v
rtl/common/macros/fakeram7_256x34.v
rtl/common/macros/fakeram7_64x21.v
rtl/common/macros/fakeram7_64x25.v
rtl/common/macros/fakeram7_64x256.v
rtl/common/macros/fakeram7_64x28.v
rtl/common/macros/fakeram_256x128.v
rtl/common/macros/fakeram_256x64.v
rtl/common/macros/fakeram_32x46.v
rtl/common/macros/fakeram_512x8.v
rtl/common/macros/fakeram_64x20.v
rtl/common/macros/fakeram_64x22.v
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/dn_ram_sp_tile.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_1r1w.v
dv/checkers/dn_ram_sp_chk.sv
dv/checkers/dn_ram_1r1w_chk.sv
dv/unit/common_ram/tb.sv
