#!/bin/bash
# ============================================================================
# run_faulty.sh : check that the models catch deliberate test bugs
# ============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model_faulty}
shift || true
mkdir -p "$out"

# ============================================================================
# Deliberate test bugs
# ============================================================================
# Each bug is applied to a copy of its model in its own folder under the
# output folder. The model itself has no switch for any of them. A bug that
# names no model file edits iocb_msg.m.
#
# name        run          model        line of the model            replaced by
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
  "cmd_fill    inv_read     iommu_inv.m @    & walk.epoch = epoch & cst != C_ISSUED@    & walk.epoch = epoch"
  "old_fill    inv_read     iommu_inv.m @    & walk.epoch = epoch & cst != C_ISSUED@    & cst != C_ISSUED"
  "old_step    inv_read     iommu_inv.m @      if WCACHE = 1 & walk.epoch = epoch & !running then@      if WCACHE = 1 & !running then"
  "old_join    inv_read     iommu_inv.m @              | ((walk.st = W_READ | walk.st = W_TAIL) & walk.epoch = epoch@              | ((walk.st = W_READ | walk.st = W_TAIL)"
  "end_join    inv_read     iommu_inv.m @              | ((walk.st = W_READ | walk.st = W_TAIL) & walk.epoch = epoch@              | ((walk.st = W_READ | walk.st = W_TAIL | walk.st = W_END) & walk.epoch = epoch"
  "late_epoch  inv_read     iommu_inv.m @              nq[c].e[i].ver := tlb[q[c].e[i].way].ver;@              nq[c].e[i].ver := tlb[q[c].e[i].way].ver; nq[c].e[i].epoch := epoch;"
  "hit_vector  inv_read     iommu_inv.m @  return InHit(t) | Compared(t);@  return InHit(t);"
  "old_queued  inv_read     iommu_inv.m @      if !OldQueued() then@      if true then"
  "no_drain    inv_read     iommu_inv.m @      if forall c : Cid do drain[c] = 0 endforall then@      if true then"
  "drain_load  inv_read     iommu_inv.m @          ndrain[c] := nout[c].n;@          ndrain[c] := out[c].n;"
  "held_fill   inv_read     iommu_inv.m @      elsif walk.epoch != epoch | running then@      elsif running then"
  "twice       inv_read     iommu_inv.m @          PopHead(nq[c]);@          if c = 0 then PopHead(nq[c]); endif;"
)

# ============================================================================
# One bug
# ============================================================================

# A bug counts as caught only by a property or assertion with a counterexample.
# A time-out, a build failure or an unreached cover point is a miss.
try() {
  local name=$1 config=$2 model=$3 original=$4 replacement=$5
  local dir="$out/$name" result steps

  mkdir -p "$dir"
  if [ "$(grep -c -x -F "$original" "$root/$model")" != 1 ]; then
    echo "$name: MISSED, the line to replace is not found exactly once in $model"
    return 1
  fi
  awk -v from="$original" -v to="$replacement" \
      '$0 == from { print to; next } { print }' "$root/$model" > "$dir/$model"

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

# Bugs are chosen by name, run or model file, from the arguments or else from
# MODEL_BUGS, and every bug is tried when neither names any.
read -r -a chosen <<< "${*:-${MODEL_BUGS:-}}"
table=()
for entry in "${bugs[@]}"; do
  read -r name config model <<< "${entry%%@*}"
  table+=("$name $config ${model:-iocb_msg.m}")
done

status=0
for word in "${chosen[@]}"; do
  if ! printf '%s\n' "${table[@]}" | awk -v w="$word" '$1 == w || $2 == w || $3 == w { f = 1 } END { exit !f }'; then
    echo "$word: MISSED, no bug, run or model of that name"
    status=1
  fi
done

for index in "${!bugs[@]}"; do
  entry=${bugs[$index]}
  rest=${entry#*@}
  read -r name config model <<< "${table[$index]}"
  if [ ${#chosen[@]} -gt 0 ] && [[ " ${chosen[*]} " != *" $name "* ]] \
     && [[ " ${chosen[*]} " != *" $config "* ]] && [[ " ${chosen[*]} " != *" $model "* ]]; then
    continue
  fi
  try "$name" "$config" "$model" "${rest%%@*}" "${rest#*@}" || status=1
done

exit $status
