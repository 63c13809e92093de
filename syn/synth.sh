#!/usr/bin/env bash
# ============================================================================
# synth.sh : synthesize agl_iocb and time it before placement
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/.." && pwd)
work=${AGL_SYN_WORK:-$root/build/syn}

# abc can hang with a long TMPDIR
export TMPDIR=/tmp

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "synth: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" "$@")

"${flow[@]}" synth
"${flow[@]}" run RUN_SCRIPT="$root/syn/report.tcl" RUN_LOG_NAME_STEM=agl_report

report="$work/logs/asap7/agl_iocb/base/agl_report.log"
if ! grep -q "^worst slack" "$report"; then
  echo "synth: timing report incomplete, see $report" >&2
  exit 1
fi
echo "synth: report in $report"
