#!/bin/bash
# ============================================================================
# run_formal.sh : SymbiYosys proofs of the ordering, pool and read units
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal}
mkdir -p "$out"
out=$(cd "$out" && pwd)

cd "$root/dv/formal"
sby -f free_list.sby --prefix "$out/free_list"
sby -f b_slots.sby --prefix "$out/b_slots"
sby -f order.sby --prefix "$out/order"
sby --sequential -f snoop.sby --prefix "$out/snoop"
sby -f rob.sby --prefix "$out/rob"
