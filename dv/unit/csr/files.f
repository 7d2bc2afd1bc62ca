+incdir+rtl/include
rtl/common/macros/fakeregfile_128x64.v
rtl/common/macros/fakeregfile_32x46.v
rtl/common/macros/fakeregfile_64x64.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_skid.v
rtl/csr/dn_csr_cmd.v
rtl/csr/dn_csr_vectors.v
rtl/csr/dn_csr.v
dv/checkers/dn_ram_1r1w_chk.sv
dv/checkers/dn_skid_chk.sv
dv/checkers/dn_csr_chk.sv
dv/unit/csr/tb.sv
