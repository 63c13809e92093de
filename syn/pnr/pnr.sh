#!/usr/bin/env bash
# ============================================================================
# pnr.sh : lay out one unit and check the routed result
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
unit=${1:?usage: pnr.sh UNIT [synth]}
stage=${2:-finish}
work=$root/build/pnr/$unit

# abc can hang with a long TMPDIR
export TMPDIR=/tmp

if [[ -z "${FLOW_HOME:-}" || ! -f "$FLOW_HOME/Makefile" ]]; then
  echo "pnr: FLOW_HOME does not point at the OpenROAD flow scripts" >&2
  exit 1
fi

flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/pnr/config.mk" AGL_UNIT="$unit"
      WORK_HOME="$work" NUM_CORES="${NUM_CORES:-2}")

"${flow[@]}" "$stage"
if [[ $stage == synth ]]; then
  grep -m1 " cells$" "$work/reports/asap7/$unit/base/synth_stat.txt"
  "${flow[@]}" run RUN_SCRIPT="$root/syn/pnr/through_paths.tcl" RUN_LOG_NAME_STEM=agl_through_paths >/dev/null
  grep "^port bits\|^through\|^worst slack" "$work/logs/asap7/$unit/base/agl_through_paths.log"
  exit 0
fi

"${flow[@]}" run RUN_SCRIPT="$root/syn/pnr/report.tcl" RUN_LOG_NAME_STEM=agl_pnr_report
python3 "$root/syn/pnr/check_reports.py" "$work" "$unit"
