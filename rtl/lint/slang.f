// -----------------------------------------------------------------------------
// slang.f
// slang options and waivers for lint of the shipped builds
// -----------------------------------------------------------------------------

// Verilog-2005 parameters and integer loop indices are 32-bit signed, so every
// index product or compare with a vector mixes types by construction. Widths
// are still checked by Verilator's WIDTH rules and slang's width warnings.
-Wno-arith-op-mismatch
-Wno-sign-compare
