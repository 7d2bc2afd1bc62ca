# -----------------------------------------------------------------------------
# fifo.sby
# FIFO occupancy and order, flop and RAM storage
# -----------------------------------------------------------------------------
# The RAM build needs 4,096 data bits and is checked on four of its lanes.

[tasks]
flop_mux
flop_direct
ram

[options]
mode prove

[engines]
abc pdr

[script]
flop_mux: read_slang -G WIDTH=3 -G DEPTH=4 dn_ram_rf_tile.v dn_ram_1r1w.v dn_fifo.v dn_fifo_formal.sv --top dn_fifo_formal
flop_direct: read_slang -G WIDTH=3 -G DEPTH=5 dn_ram_rf_tile.v dn_ram_1r1w.v dn_fifo.v dn_fifo_formal.sv --top dn_fifo_formal
ram: read_slang -G WIDTH=1024 -G DEPTH=4 -G DATA_BITS=4 dn_ram_rf_tile.v dn_ram_1r1w.v dn_fifo.v dn_fifo_formal.sv --top dn_fifo_formal
prep -top dn_fifo_formal

[files]
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_fifo.v
dv/formal/fifo/dn_fifo_formal.sv
