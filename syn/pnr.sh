#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:?usage: pnr.sh BUILD_DIR TOP}"
build=$(cd "$1" && pwd)
top=${2:?usage: pnr.sh BUILD_DIR TOP}
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
cores=${NUM_CORES:-3}

source "$root/syn/flow_setup.sh"

# LAYOUT
# A failed stage still gets its reports read, so the check names what is missing
status=0
"${flow[@]}" finish || status=$?

# TIMING PER CORNER
results=$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
reports=$("${flow[@]}" -s print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')
logs=$("${flow[@]}" -s print-LOG_DIR | sed -n 's/^LOG_DIR: //p')
export GYB_WC_LIBS=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
export GYB_BC_LIBS=$("${flow[@]}" -s print-BC_LIB_FILES | sed -n 's/^BC_LIB_FILES: //p')
export GYB_RESULTS="$results"
export GYB_REPORT="$reports/gyb_corners.rpt"
rm -f "$GYB_REPORT"
if [ -f "$results/6_final.odb" ]; then
  openroad -no_init -no_splash -threads "$cores" -exit "$root/syn/pnr_corners.tcl" \
    >"$logs/gyb_corners.log" 2>&1 || status=1
fi

# SUMMARY
python3 "$root/syn/check_pnr.py" "$reports" "$logs" || status=1
exit "$status"
