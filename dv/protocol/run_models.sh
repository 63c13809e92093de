#!/bin/bash
# ============================================================================
# run_models.sh : build and check the protocol models with rumur
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")" && pwd)
out=${1:-build/model}
mkdir -p "$out"

# message model, one run per configuration
check() {
  local name=$1 model=$2 faults=$3 phantom=$4
  sed -e "s/^  FAULTS  : [01];/  FAULTS  : $faults;/" \
      -e "s/^  PHANTOM : [01];/  PHANTOM : $phantom;/" \
      "$model" > "$out/$name.m"
  rumur --quiet --deadlock-detection stuck --symmetry-reduction off \
    --threads 2 "$out/$name.m" --output "$out/$name.c"
  cc -O2 -mcx16 -o "$out/$name" "$out/$name.c" -lpthread
  timeout 300 "$out/$name" > "$out/$name.log" 2>&1 || true
  if grep -q "No error found" "$out/$name.log"; then
    echo "$name: pass, $(grep -E 'states, .* rules fired' "$out/$name.log" | sed 's/^\s*//')"
  else
    echo "$name: FAIL, see $out/$name.log"
    return 1
  fi
}

status=0
check msg_base   "$root/iocb_msg.m"  0 1 || status=1
check msg_faults "$root/iocb_msg.m"  1 0 || status=1
check pipe       "$root/iocb_pipe.m" 0 0 || status=1

exit $status
