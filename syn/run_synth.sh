#!/usr/bin/env bash
# Synthesize the production-size top with the OpenROAD flow and time it:
# run_synth.sh WORK_DIR
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
work="$(mkdir -p "$1" && cd "$1" && pwd)"
export TMPDIR=/tmp
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "synth: FLOW_HOME does not point at the OpenROAD flow" >&2
  exit 1
fi
cd "$work"
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" HK_ROOT="$root" \
  FLOW_VARIANT=synth WORK_HOME="$work" NUM_CORES="$(nproc)" synth 2>&1 | tee "$work/flow.log" | tail -n 5
make -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk" HK_ROOT="$root" \
  FLOW_VARIANT=synth WORK_HOME="$work" NUM_CORES="$(nproc)" \
  SYNTH_REPORT_DIR="$work" floorplan 2>&1 | tee -a "$work/flow.log" | tail -n 5
python3 "$root/syn/report.py" "$work"
