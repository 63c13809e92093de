#!/bin/bash
# ============================================================================
# run_models.sh : build and check the protocol models with rumur
# ============================================================================

set -uo pipefail

root=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
shift || true
models=${MODEL_DIR:-$root}
limit=300
threads=2
mkdir -p "$out"

# ============================================================================
# Configurations
# ============================================================================
# name        model        constants
configs=(
  "msg_snoop    iocb_msg.m   NW1=2 NL=2 NRES=4 DQD=2 PHANTOM=1 READS=0 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=0 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=1 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_retry    iocb_msg.m   NW1=2 NL=3 NRES=2 DQD=1 PHANTOM=0 READS=0 RDLAST=1 RDSHORT=0 RELAXED=0 PARTIAL=0 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=1 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_fault    iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=0 ERRORS=1 TIMEOUTS=1 SPURIOUS=1 POISON=0 FAULTS=1 CLEARS=1 CLEARREAD=0 PROGRESS=1"
  "msg_contain  iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=0 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=2 CLEARS=2 CLEARREAD=0 PROGRESS=1"
  "msg_phread   iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=2 PHANTOM=1 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=0 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=1 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_rdshort  iocb_msg.m   NW1=1 NL=3 NRES=2 DQD=1 PHANTOM=0 READS=1 RDLAST=1 RDSHORT=1 RELAXED=0 PARTIAL=0 ERRORS=0 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=1 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_partfail iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=0 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=1 TIMEOUTS=1 SPURIOUS=0 POISON=1 FAULTS=1 CLEARS=1 CLEARREAD=0 PROGRESS=1"
  "msg_tworead  iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=2 RDLAST=0 RDSHORT=0 RELAXED=0 PARTIAL=0 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=2 CLEARS=2 CLEARREAD=0 PROGRESS=1"
  "msg_rdpart   iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=1 TIMEOUTS=1 SPURIOUS=0 POISON=0 FAULTS=1 CLEARS=1 CLEARREAD=0 PROGRESS=1"
  "msg_phfault  iocb_msg.m   NW1=2 NL=2 NRES=4 DQD=2 PHANTOM=1 READS=0 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=1 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_phtime   iocb_msg.m   NW1=2 NL=2 NRES=4 DQD=2 PHANTOM=1 READS=0 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=0 TIMEOUTS=1 SPURIOUS=0 POISON=0 FAULTS=1 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_tworelax iocb_msg.m   NW1=0 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=2 RDLAST=0 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=2 CLEARS=2 CLEARREAD=0 PROGRESS=1"
  "msg_three    iocb_msg.m   NS=3 NW1=0 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=2 RDLAST=0 RDSHORT=0 RELAXED=0 PARTIAL=0 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 FAULTS=3 CLEARS=3 CLEARREAD=1 PROGRESS=1"
  "msg_rdpoison iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=0 TIMEOUTS=0 SPURIOUS=0 POISON=1 FAULTS=1 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_phclear  iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=1 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=0 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 COMPERR=0 FAULTS=1 CLEARS=1 CLEARREAD=0 PROGRESS=1"
  "msg_comperr  iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=0 TIMEOUTS=1 SPURIOUS=0 POISON=0 COMPERR=1 FAULTS=2 CLEARS=0 CLEARREAD=0 PROGRESS=1"
  "msg_twolast  iocb_msg.m   NW1=0 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=2 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=1 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 COMPERR=0 FAULTS=2 CLEARS=2 CLEARREAD=0 PROGRESS=1"
  "msg_phtread  iocb_msg.m   NW1=1 NL=2 NRES=4 DQD=1 PHANTOM=1 READS=1 RDLAST=1 RDSHORT=0 RELAXED=1 PARTIAL=0 ERRORS=0 TIMEOUTS=1 SPURIOUS=0 POISON=0 COMPERR=0 FAULTS=1 CLEARS=1 CLEARREAD=0 PROGRESS=1"
  "msg_threerlx iocb_msg.m   NS=3 NW1=0 NL=2 NRES=4 DQD=1 PHANTOM=0 READS=2 RDLAST=0 RDSHORT=0 RELAXED=1 PARTIAL=0 ERRORS=1 TIMEOUTS=0 SPURIOUS=0 POISON=0 COMPERR=0 FAULTS=3 CLEARS=3 CLEARREAD=1 PROGRESS=1"
  "pipe         iocb_pipe.m"
  "inv_read     iommu_inv.m  WRITES=1 READS=2 CHANGES=1 COMMANDS=2 ALLCMD=1 SYNCCMD=1 WCACHE=1 PROGRESS=1"
  "inv_write    iommu_inv.m  WRITES=2 READS=1 CHANGES=1 COMMANDS=2 ALLCMD=1 SYNCCMD=1 WCACHE=1 PROGRESS=1"
)

# ============================================================================
# One run
# ============================================================================

check() {
  local name=$1 model=$2
  shift 2
  local src="$out/$name.m" log="$out/$name.log"
  local edits=() setting

  for setting in "$@"; do
    edits+=(-e "s/^\(  ${setting%%=*} *: *\)[0-9][0-9]*;/\1${setting#*=};/")
  done
  if [ ${#edits[@]} -gt 0 ]; then
    sed "${edits[@]}" "$models/$model" > "$src"
  else
    cp "$models/$model" "$src"
  fi
  for setting in "$@"; do
    if ! grep -q "^  ${setting%%=*} *: *${setting#*=};" "$src"; then
      echo "$name: FAIL, constant ${setting%%=*} not found in $model"
      return 1
    fi
  done

  if ! rumur --quiet --deadlock-detection stuck --symmetry-reduction off \
       --threads "$threads" "$src" --output "$out/$name.c" > "$log" 2>&1; then
    echo "$name: FAIL, rumur did not build the verifier, see $log"
    return 1
  fi
  if ! cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread >> "$log" 2>&1; then
    echo "$name: FAIL, verifier did not compile, see $log"
    return 1
  fi

  local start=$SECONDS rc=0
  timeout "$limit" "$out/$name" > "$log" 2>&1 || rc=$?
  local seconds=$((SECONDS - start))
  local figures
  figures=$(grep -E '^\s*[0-9]+ states, [0-9]+ rules fired' "$log" | tail -1 | \
            sed -E 's/^\s*([0-9]+) states, ([0-9]+) rules fired.*/\1 states, \2 rules fired/')

  # A time-out or a crash never counts as a pass
  if [ $rc -eq 124 ]; then
    echo "$name: FAIL, timed out after $limit s, see $log"
    return 1
  fi
  if [ $rc -eq 0 ] && grep -q "No error found" "$log" && [ -n "$figures" ]; then
    echo "$name: pass, $figures, $seconds s"
    return 0
  fi
  local reason steps missed
  reason=$(grep -A3 "error trace for the error" "$log" | grep -m1 -v -E 'error trace|^\s*$' | sed 's/^\s*//')
  if [ -z "$reason" ]; then
    reason=$(grep -m1 -E '^\s*liveness property ".*" violated' "$log" | sed -E 's/^\s*//; s/:$//')
  fi
  missed=$(grep -E '^\s*cover ".*" not hit' "$log" | sed -E 's/^\s*cover "(.*)" not hit/\1/' | paste -sd ';' -)
  if [ -z "$reason" ] && [ -n "$missed" ]; then
    echo "$name: FAIL, cover not reached: $missed, ${figures:-no figures}, $seconds s, see $log"
    return 1
  fi
  steps=$(grep -c -E '^Rule .* fired\.$' "$log")
  echo "$name: FAIL, ${reason:-no result in log}, counterexample of $steps steps, ${figures:-no figures}, $seconds s, see $log"
  return 1
}

# ============================================================================
# Runs
# ============================================================================

# Runs are chosen by name or by model file, from the arguments or else from
# MODEL_RUNS, and every run is made when neither names any.
read -r -a chosen <<< "${*:-${MODEL_RUNS:-}}"
status=0
for word in "${chosen[@]}"; do
  if ! printf '%s\n' "${configs[@]}" | awk -v w="$word" '$1 == w || $2 == w { f = 1 } END { exit !f }'; then
    echo "$word: FAIL, no run or model of that name"
    status=1
  fi
done

for entry in "${configs[@]}"; do
  read -r -a fields <<< "$entry"
  if [ ${#chosen[@]} -gt 0 ] && [[ " ${chosen[*]} " != *" ${fields[0]} "* ]] \
     && [[ " ${chosen[*]} " != *" ${fields[1]} "* ]]; then
    continue
  fi
  check "${fields[@]}" || status=1
done

exit $status
