+incdir+rtl/include
+incdir+rtl/common
rtl/common/dn_fifo.v
rtl/common/dn_skid.v
rtl/common/dn_rr_arb.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_sp.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_sp_tile.v
rtl/dma/dn_dma_rd.v
rtl/dma/dn_dma_wr.v
rtl/dma/dn_dma.v
dv/checkers/dn_dma_chk.sv
dv/unit/dma/tb.sv
