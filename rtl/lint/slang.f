// -----------------------------------------------------------------------------
// slang.f
// slang options and waivers for lint of the shipped builds
// -----------------------------------------------------------------------------

// Verilog-2005 parameters and integer loop indices are 32-bit signed, so every
// index product or compare with a vector mixes types by construction. Widths
// are still checked by Verilator's WIDTH rules and slang's width warnings.
-Wno-arith-op-mismatch
-Wno-sign-compare
# Shared FIFOs and queues expose occupancy and ready outputs that many users do
# not need, and those are left open on purpose.
-Wno-empty-output-connection
# Unused nets and ports are checked by Verilator's UNUSED rules, which take a
# waiver with its reason at the line. Nets kept only for the bound checkers
# (queue room flags) and the write response ID, which the host always returns
# as 0, carry those waivers.
-Wno-unused-but-set-net
-Wno-unused-port
