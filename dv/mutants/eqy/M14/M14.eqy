# -----------------------------------------------------------------------------
# M14.eqy
# Delay cap compare of the reliability rulings
# -----------------------------------------------------------------------------
# At a code equal to the cap both branches of ticks_of give one shifted left by
# the cap, so the two compares pick the same value. Names that carry a
# source path differ between the two copies and are hidden.

[options]
splitnets on
insbuf    off

[gold]
read_verilog -I repo/rtl/include repo/rtl/rel/dn_rel_rule.v
prep -top dn_rel_rule
memory_map
rename -hide w:*.v:*
opt -purge
setundef -zero -init

[gate]
read_verilog -I repo/rtl/include mutant/rtl/rel/dn_rel_rule.v
prep -top dn_rel_rule
memory_map
rename -hide w:*.v:*
opt -purge
setundef -zero -init

[strategy sat]
use   sat
depth 5
