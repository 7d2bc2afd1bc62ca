#!/bin/sh
# -----------------------------------------------------------------------------
# pnr_report.sh
# Routing and corner slack of one unit layout
# -----------------------------------------------------------------------------
set -eu

run_dir=$1
logs=$(echo "$run_dir"/logs/asap7/*/base)
reports=$(echo "$run_dir"/reports/asap7/*/base)
status=0

# Routing
# The flow stops at route when a net is left unrouted, so a final layout
# means every net was routed.
if [ -f "$run_dir"/results/asap7/*/base/6_final.odb ]; then
    echo "nets       all routed"
else
    echo "nets       no final layout"
    status=1
fi

violations=$(sed -n 's/.*"detailedroute__route__drc_errors": *\([0-9]*\).*/\1/p' "$logs/5_2_route.json")
echo "violations ${violations:-missing}"
[ "${violations:-1}" -eq 0 ] || status=1

# Slack by corner
for corner in WC BC; do
    for delay in max min; do
        report="$reports/6_worst_${delay}_${corner}.rpt"
        slack=$(awk '/slack \(/ { print $1; exit }' "$report" 2>/dev/null || true)
        echo "$corner $delay     ${slack:-missing}"
        case "${slack:--}" in
            -*) status=1 ;;
        esac
    done
done

exit $status
