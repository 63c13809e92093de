#!/usr/bin/env bash
# ============================================================================
# synth.sh : synthesize one block and time it before placement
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

# The bridge by default; AGL_BLOCK=agl_iommu takes the IOMMU
block=${AGL_BLOCK:-agl_iocb}
case $block in
  agl_iocb)
    units="u_front u_order u_snoop u_read u_fabric g_merge.u_merge u_buffer u_csr"
    export AGL_SYN_MACROS=1 ;;
  agl_iommu)
    units="u_aw_txq u_ar_txq u_tlb u_walker u_wcache u_wroute u_resp u_csr"
    export AGL_SYN_MACROS=0 ;;
  *)
    echo "synth: unknown block $block" >&2
    exit 1 ;;
esac
export AGL_SYN_UNITS=$units

report="$work/logs/asap7/$block/base/agl_report.log"
flow=(make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" AGL_BLOCK="$block" WORK_HOME="$work" "$@")

"${flow[@]}" synth
rm -f "$report"
"${flow[@]}" run RUN_SCRIPT="$root/syn/report.tcl" RUN_LOG_NAME_STEM=agl_report

# Every unit, the top glue and the design total must have a summary row with
# cells and a timed slack, and the report must have run to its end. Negative
# slack, a failing endpoint or an output not driven by a flop fails the run.
if ! awk -v units="$units" '
  /^== summary/ { in_summary = 1; next }
  /^== end of report/ { finished = 1 }
  /^gated outputs [0-9]+$/ { gated = 1; gated_count = $3 }
  /^failing data endpoints [0-9]+$/ { failing = 1; failing_count = $4 }
  in_summary && $1 != "unit" && NF >= 7 { row[$1] = $0; cells[$1] = $2; ends[$1] = $6; slack[$1] = $7 }
  END {
    bad = !finished
    if (!finished) {
      print "synth: the report did not run to its end" > "/dev/stderr"
    }
    if (!gated || !failing) {
      print "synth: no output driver check or failing endpoint count" > "/dev/stderr"
      bad = 1
    }
    if (gated && gated_count + 0 != 0) {
      print "synth: " gated_count " outputs not driven by a flop" > "/dev/stderr"
      bad = 1
    }
    if (failing && failing_count + 0 != 0) {
      print "synth: " failing_count " failing data endpoints" > "/dev/stderr"
      bad = 1
    }

    n = split(units " design", need, " ")
    for (i = 1; i <= n; i++) {
      u = need[i]
      if (!(u in row) || cells[u] + 0 == 0 || ends[u] + 0 == 0 || slack[u] !~ /^-?[0-9]+\.[0-9]$/) {
        print "synth: no complete summary row for " u > "/dev/stderr"
        bad = 1
      } else if (slack[u] ~ /^-/) {
        print "synth: negative setup slack " slack[u] " ps in " u > "/dev/stderr"
        bad = 1
      }
    }
    if (!("top" in row) || (ends["top"] + 0 > 0 && slack["top"] !~ /^-?[0-9]+\.[0-9]$/)) {
      print "synth: no complete summary row for top" > "/dev/stderr"
      bad = 1
    } else if (ends["top"] + 0 > 0 && slack["top"] ~ /^-/) {
      print "synth: negative setup slack " slack["top"] " ps in top" > "/dev/stderr"
      bad = 1
    }
    exit bad
  }' "$report"; then
  echo "synth: timing check failed, see $report" >&2
  exit 1
fi

grep "^gated outputs" "$report"
sed -n '/^== summary/,/^== end of report/p' "$report"
echo "synth: report in $report"
