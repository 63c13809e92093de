#!/bin/bash
# ============================================================================
# run_faulty.sh : check that the message model catches deliberate test bugs
# ============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model_faulty}
shift || true
mkdir -p "$out"

# ============================================================================
# Deliberate test bugs
# ============================================================================
# Each bug is applied to a copy of iocb_msg.m in its own folder under the
# output folder. The model itself has no switch for any of them.
#
# name        run          line of the model            replaced by
bugs=(
  "ar_hold     msg_tworead  @  return br[b].seen | br[b].pending;@  return br[b].seen;"
  "cycle_hold  msg_contain  @  return br[b].seen | br[b].pending;@  return br[b].pending;"
  "clear_wait  msg_contain  @      br[b].pending := true;@      AdvanceEpoch(b);"
  "prev_window msg_contain  @      return g.prevfirst <= r.stamp;@      return LatestOpen(b) & g.wfirst[g.nwin - 1] <= r.stamp;"
  "merge_clear msg_three    @  if !br[b].pending then@  if true then"
  "phantom_ar  msg_phclear  @  return br[b].seen | br[b].pending;@  return br[b].pending;"
  "comp_window msg_comperr  @    s := br[b].rspc.m[0].tag;@    s := br[b].rspc.m[0].tag; if br[b].rspc.m[0].t = M_COMPERR then OpenWindow(b); endif;"
  "read_grant  msg_twolast  @    br[b].reqr.n > 0 & !Busy(br[b].reqr.m[0].line) & Room(br[b].dati)@    br[b].reqr.n > 0 & !Busy(0) & Room(br[b].dati)"
  "orphan_end  msg_phtread  @    br[b].rec[s].st := R_ORPH_REQ;@    br[b].rec[s].st := R_WAITPRED;"
  "three_relax msg_threerlx @  if !br[b].pending then@  if true then"
)

# ============================================================================
# One bug
# ============================================================================

# A bug counts as caught only by a property or assertion with a counterexample.
# A time-out, a build failure or an unreached cover point is a miss.
try() {
  local name=$1 config=$2 original=$3 replacement=$4
  local dir="$out/$name" result steps

  mkdir -p "$dir"
  if [ "$(grep -c -x -F "$original" "$root/iocb_msg.m")" != 1 ]; then
    echo "$name: MISSED, the line to replace is not found exactly once"
    return 1
  fi
  awk -v from="$original" -v to="$replacement" \
      '$0 == from { print to; next } { print }' "$root/iocb_msg.m" > "$dir/iocb_msg.m"

  result=$(MODEL_DIR="$dir" bash "$root/run_models.sh" "$dir/run" "$config" | tail -1)
  steps=$(sed -n -E 's/.*counterexample of ([0-9]+) steps.*/\1/p' <<< "$result")
  if [[ "$result" == *": FAIL, "* ]] && [[ "$result" != *"no result in log"* ]] \
     && [ -n "$steps" ] && [ "$steps" -gt 0 ]; then
    echo "$name: caught in $config, ${result#*: FAIL, }"
    return 0
  fi
  echo "$name: MISSED in $config, ${result#*: }"
  return 1
}

# ============================================================================
# Runs
# ============================================================================

status=0
for entry in "${bugs[@]}"; do
  head=${entry%%@*}
  rest=${entry#*@}
  read -r name config <<< "$head"
  if [ $# -gt 0 ] && [[ " $* " != *" $name "* ]]; then
    continue
  fi
  try "$name" "$config" "${rest%%@*}" "${rest#*@}" || status=1
done

exit $status
