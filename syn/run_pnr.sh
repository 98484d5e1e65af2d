#!/usr/bin/env bash
# Lay out one design with the OpenROAD flow: run_pnr.sh WORK_DIR DESIGN [DEFINES]
# PNR_TARGET stops the flow at an earlier step, such as synth.
set -euo pipefail
root="$(cd "$(dirname "$0")/.." && pwd)"
work="$(mkdir -p "$1" && cd "$1" && pwd)"
design="$2"
defines="${3:-}"
export TMPDIR=/tmp
if [ -z "${FLOW_HOME:-}" ] || [ ! -f "$FLOW_HOME/Makefile" ]; then
  echo "pnr: FLOW_HOME does not point at the OpenROAD flow" >&2
  exit 1
fi
command -v openroad >/dev/null || { echo "pnr: openroad not found" >&2; exit 1; }

# make pnr calls this from make, whose directory lines would enter elapsed.txt.
flow=(make --no-print-directory -f "$FLOW_HOME/Makefile" DESIGN_CONFIG="$root/syn/config.mk"
  HK_ROOT="$root" DESIGN_NAME="$design" HK_DEFINES="$defines" FLOW_VARIANT=pnr
  WORK_HOME="$work/$design" NUM_CORES="${NUM_CORES:-4}")
log="$work/$design.${PNR_TARGET:-finish}.log"

# A run with other defines starts afresh, because the flow does not see them change.
if [ -f "$work/$design/source.txt" ] &&
  ! grep -qxF "defines ${defines:-none}" "$work/$design/source.txt"; then
  rm -rf "${work:?}/$design"
fi

# The commit and defines go beside the reports, so that a figure names its source.
mkdir -p "$work/$design"
{
  echo "commit $(git -C "$root" rev-parse HEAD)"
  echo "modified $(git -C "$root" status --porcelain --untracked-files=no -- rtl syn/config.mk \
    syn/constraint.sdc syn/pnr_corners.tcl syn/pnr_port_clocks.tcl syn/pnr_grt_hold.tcl | wc -l)"
  echo "defines ${defines:-none}"
} >"$work/$design/source.txt"

# LAYOUT
cd "$work/$design"
if ! nice -n 5 "${flow[@]}" "${PNR_TARGET:-finish}" >"$log" 2>&1; then
  tail -n 30 "$log"
  echo "pnr: flow failed for $design, log in $log" >&2
  exit 1
fi
"${flow[@]}" elapsed >"$work/$design/elapsed.txt" 2>>"$log"

# TIMING PER CORNER
# The flow's own report gives the worst slack over both corners only.
if [ "${PNR_TARGET:-finish}" = finish ] &&
  ! "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr_corners.tcl" RUN_LOG_NAME_STEM=6_corners >"$work/$design.corners.log" 2>&1; then
  tail -n 30 "$work/$design.corners.log"
  echo "pnr: corner timing failed for $design" >&2
  exit 1
fi
