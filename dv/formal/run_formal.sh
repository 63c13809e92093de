#!/bin/bash
# ============================================================================
# run_formal.sh : SymbiYosys proofs of the ordering engine and reorder buffer
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
out=${1:-$root/build/formal}
mkdir -p "$out"
out=$(cd "$out" && pwd)

cd "$root/dv/formal"
sby -f order.sby --prefix "$out/order"
sby -f rob.sby --prefix "$out/rob"
