# -----------------------------------------------------------------------------
# bitmap.sby
# Bitmap find contents and progress, 256 bits
# -----------------------------------------------------------------------------
# Both tasks are bounded at 12 cycles, past which the solvers take too long.
# Reset and init_done take the first three, so an index can be set, handed
# out, cleared and then looked for again. The contents task limits set and
# clear to the low four indices of each word. The progress task limits them
# to the lowest index of each word, which leaves room for an index set in
# either of the first two cycles after init_done to be seen late.

[tasks]
contents
progress

[options]
mode bmc
depth 12

[engines]
smtbmc bitwuzla

[script]
contents: read_slang -G N=256 -G FEW_BITS=4 dn_ram_rf_tile.v dn_ram_1r1w.v dn_bitmap_find.v dn_bitmap_find_formal.sv --top dn_bitmap_find_formal
progress: read_slang -G N=256 -G FEW_BITS=1 -G BOUND=5 dn_ram_rf_tile.v dn_ram_1r1w.v dn_bitmap_find.v dn_bitmap_find_formal.sv --top dn_bitmap_find_formal
prep -top dn_bitmap_find_formal

[files]
rtl/common/dn_ram_rf_tile.v
rtl/common/dn_ram_1r1w.v
rtl/common/dn_bitmap_find.v
dv/formal/bitmap/dn_bitmap_find_formal.sv
