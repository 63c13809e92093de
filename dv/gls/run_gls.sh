#!/usr/bin/env bash
# ============================================================================
# run_gls.sh : synthesize the small top and simulate its netlist
# ============================================================================

set -euo pipefail

root=$(cd "$(dirname "$0")/../.." && pwd)
work=$root/build/gls
cells=${FLOW_HOME:?FLOW_HOME is not set}/platforms/asap7/verilog/stdcell
mkdir -p "$work"

# ============================================================================
# Netlist
# ============================================================================
# The top is synthesized with the layout configuration, so the netlist has
# the layout's reduced sizes.

start=$(date +%s)
bash "$root/syn/pnr/pnr.sh" agl_iocb synth
echo "gls: synthesis took $(( $(date +%s) - start )) s (0 s when up to date)"

synthesized=$root/build/pnr/agl_iocb/results/asap7/agl_iocb/base/1_2_yosys.v
sed -e 's/^module agl_iocb(/module agl_iocb_netlist(/' "$synthesized" > "$work/agl_iocb_netlist.v"
if ! grep -q "^module agl_iocb_netlist(" "$work/agl_iocb_netlist.v"; then
  echo "gls: no agl_iocb module in $synthesized" >&2
  exit 1
fi

# Sizes as synthesized, from the layout configuration
sizes=$(make -s -f "$root/syn/pnr/config.mk" AGL_ROOT="$root" AGL_UNIT=agl_iocb \
  --eval 'agl-sizes: ; @echo $(VERILOG_TOP_PARAMS)' agl-sizes)
defines=()
read -r -a pairs <<< "$sizes"
for (( i = 0; i < ${#pairs[@]}; i += 2 )); do
  defines+=("-DAGL_NETLIST_${pairs[i]}=${pairs[i+1]}")
done
if (( ${#defines[@]} != 5 )); then
  echo "gls: expected five sizes from the layout configuration, got '$sizes'" >&2
  exit 1
fi

# ============================================================================
# Reset from unknown state
# ============================================================================

sources=(
  "$root/rtl/pkg/agl_pkg.sv"
  "$root/rtl/pkg/agl_fabric_pkg.sv"
  "$root/rtl/pkg/agl_csr_pkg.sv"
  "$work/agl_iocb_netlist.v"
  "$root/dv/gls/agl_iocb_gls.sv"
  "$root/dv/gls/fakeregfile_128x64.v"
  "$cells"/asap7sc7p5t_*_RVT_*.v
  "$cells/empty.v"
)

# The cell models' specify blocks are not simulated, because this is a
# zero-delay run. Icarus still warns that it cannot parse some of them.
rm -f "$work/reset_x.vvp"
start=$(date +%s)
iverilog -g2012 -gno-specify "${defines[@]}" -s agl_reset_x_tb -o "$work/reset_x.vvp" \
  "${sources[@]}" "$root/dv/gls/agl_reset_x_tb.sv" 2>&1 | grep -v "sorry: ifnone with an edge-sensitive path" || true
if [[ ! -f "$work/reset_x.vvp" ]]; then
  echo "gls: the reset testbench did not compile" >&2
  exit 1
fi
vvp -n "$work/reset_x.vvp" | tee "$work/reset_x.log"
echo "gls: reset check took $(( $(date +%s) - start )) s"
if ! grep -q "^PASS reset from X" "$work/reset_x.log"; then
  echo "gls: reset from X failed, see $work/reset_x.log" >&2
  exit 1
fi

# ============================================================================
# Top-level tests on the netlist
# ============================================================================

python3 "$root/dv/gls/run_gls.py" "$work" "$sizes" "${sources[@]}"
