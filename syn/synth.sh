#!/usr/bin/env bash
set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
mkdir -p "${1:?usage: synth.sh BUILD_DIR [TOP]}"
build=$(cd "$1" && pwd)
: "${FLOW_HOME:?FLOW_HOME must name the flow folder of OpenROAD-flow-scripts}"
top=${2:-gyb_l2_top}
cores=${NUM_CORES:-4}

source "$root/syn/flow_setup.sh"

# SYNTHESIS
"${flow[@]}" synth

# SLOW CORNER TIMING
results=$("${flow[@]}" -s print-RESULTS_DIR | sed -n 's/^RESULTS_DIR: //p')
reports=$("${flow[@]}" -s print-REPORTS_DIR | sed -n 's/^REPORTS_DIR: //p')
export STA_LIB_FILES=$("${flow[@]}" -s print-WC_LIB_FILES | sed -n 's/^WC_LIB_FILES: //p')
export STA_NETLIST="$results/1_2_yosys.v"
export STA_SDC="$build/src/syn/constraint.sdc"
export STA_TOP="$top"
export STA_REPORTS="$build/reports"
mkdir -p "$STA_REPORTS"
cp "$reports/synth_stat.txt" "$STA_REPORTS/"
sta -no_init -no_splash -threads "$cores" -exit "$root/syn/sta.tcl" |
  tee "$STA_REPORTS/sta.log"

# SUMMARY
python3 "$root/syn/check_reports.py" "$STA_REPORTS"
