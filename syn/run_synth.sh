#!/usr/bin/env bash
# Synthesize and time one design: run_synth.sh WORK_DIR [TOP]
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
work="$(mkdir -p "$1" && cd "$1" && pwd)"
top="${2:-hk_rsp}"
export TMPDIR=/tmp
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not point at the OpenROAD flow" >&2
  exit 1
fi
for tool in yosys openroad python3; do
  command -v "$tool" >/dev/null || { echo "synth: $tool not found" >&2; exit 1; }
done

flow=(make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" HK_ROOT="$root"
  DESIGN_NAME="$top" FLOW_VARIANT=synth WORK_HOME="$work" NUM_CORES="${NUM_CORES:-4}")
flow_var() {
  "${flow[@]}" -s "print-$1" | sed -n "s|^$1: *||p"
}
results="$(flow_var RESULTS_DIR)"
reports="$(flow_var REPORTS_DIR)"
log="$work/$top.flow.log"

# SYNTHESIS
cd "$work"
if ! nice -n 10 "${flow[@]}" synth >"$log" 2>&1; then
  tail -n 30 "$log"
  echo "synth: flow failed for $top, log in $log" >&2
  exit 1
fi

# TIMING AT THE SLOW CORNER
HK_TOP="$top" HK_ODB="$results/1_synth.odb" HK_SDC="$root/syn/constraint.sdc" \
  HK_LIBS="$(flow_var LIB_FILES)" HK_REPORT="$reports/sta.rpt" \
  nice -n 10 openroad -no_init -no_splash -threads "${NUM_CORES:-4}" -exit "$root/syn/sta.tcl" \
  >"$work/$top.sta.log" 2>&1 || {
  tail -n 30 "$work/$top.sta.log"
  echo "synth: timing failed to run for $top" >&2
  exit 1
}

python3 "$root/syn/report.py" "$reports/synth_stat.txt" "$reports/sta.rpt"
