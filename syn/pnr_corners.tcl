# -----------------------------------------------------------------------------
# pnr_corners.tcl
# Worst setup and hold path at each corner
# -----------------------------------------------------------------------------

foreach corner $::env(CORNERS) {
    foreach delay {max min} {
        report_checks -path_delay $delay -corner $corner -group_path_count 1 -digits 1 \
            > $::env(REPORTS_DIR)/6_worst_${delay}_${corner}.rpt
    }
}
