# -----------------------------------------------------------------------------
# cell_alloc.sby
# Free list ownership and conservation, 4 and 5 cells
# -----------------------------------------------------------------------------

[tasks]
cells_4
cells_5

[options]
mode prove

[engines]
abc pdr

[script]
cells_4: read_slang -G CELLS=4 dn_ram_rf_tile.v dn_ram_1r1w.v dn_fifo.v dn_cell_alloc.v dn_cell_alloc_formal.sv --top dn_cell_alloc_formal
cells_5: read_slang -G CELLS=5 dn_ram_rf_tile.v dn_ram_1r1w.v dn_fifo.v dn_cell_alloc.v dn_cell_alloc_formal.sv --top dn_cell_alloc_formal
prep -top dn_cell_alloc_formal

[files]
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
rtl/common/dn_cell_alloc.v
dv/formal/cell_alloc/dn_cell_alloc_formal.sv
