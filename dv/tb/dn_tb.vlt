// ----------------------------------------------------------------------------
// dn_tb.vlt
// Lint waivers for the testbench models
// ----------------------------------------------------------------------------
`verilator_config

// Models keep their bookkeeping in variables updated at the clock edge and
// drive their ports with nonblocking assignments.
lint_off -rule BLKSEQ       -file "*dv/tb/*"
lint_off -rule BLKSEQ       -file "*dv/unit/*"

// Counters and settings start from their declared values.
lint_off -rule PROCASSINIT  -file "*dv/tb/*"
lint_off -rule PROCASSINIT  -file "*dv/unit/*"

// Packages carry the classes they define.
lint_off -rule DECLFILENAME -file "*dv/tb/*"

// Class members written through handles are reported as undriven.
lint_off -rule UNDRIVEN     -file "*dv/tb/dn_tb_pkg.sv"

// Port fields meet 32- and 64-bit counters and byte helpers, and widening them
// is intended. Truncation stays checked.
lint_off -rule WIDTHEXPAND  -file "*dv/tb/*"
lint_off -rule WIDTHEXPAND  -file "*dv/unit/*"

// Directed phases of a unit test take over signals and state that its random
// processes drive the rest of the time.
lint_off -rule MULTIDRIVEN      -file "*dv/unit/*"
lint_off -rule MULTIDRIVENPROC  -file "*dv/unit/*"
