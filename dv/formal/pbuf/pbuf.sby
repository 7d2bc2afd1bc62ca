# -----------------------------------------------------------------------------
# pbuf.sby
# Bounded proof of cell admission, 12 cells, depth 25
# -----------------------------------------------------------------------------
# The harness sees the admission block through its ports alone. From step 22
# on, each step takes about twice as long as the one before. At four cells
# neither abc pdr (five minutes) nor this check (ten minutes, to step 19)
# finished, so the 12-cell bounded check is the one kept.

[options]
mode bmc
depth 25

[engines]
smtbmc bitwuzla

[script]
read_slang -I . -D FORMAL dn_defs.vh dn_ram_1r1w.v dn_ram_rf_tile.v dn_fifo.v dn_cell_alloc.v dn_pbuf_admit.v dn_pbuf_formal.sv --top dn_pbuf_formal
prep -top dn_pbuf_formal

[files]
rtl/include/dn_defs.vh
rtl/common/dn_ram_1r1w.v
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_fifo.v
rtl/common/dn_cell_alloc.v
rtl/pbuf/dn_pbuf_admit.v
dv/formal/pbuf/dn_pbuf_formal.sv
