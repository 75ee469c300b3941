#!/usr/bin/env bash
# Synthesize a build with the OpenROAD flow scripts and report timing at both corners
set -euo pipefail
build="${1:-large}"
root="$PWD"
work="$root/build/orfs_$build"
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
mkdir -p "$work"
echo "synth: yosys through the flow, $build build"
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" IPK_ROOT="$root" IPK_BUILD="$build" \
  synth >"$work/synth.log" 2>&1 || { tail -30 "$work/synth.log"; echo "synth: FAILED"; exit 1; }
netlist=$(find "$work/results" -name 1_synth.v -o -name 1_2_yosys.v | head -1)
[ -n "$netlist" ] || { echo "synth: no netlist"; exit 1; }
echo "synth: timing with OpenSTA"
IPK_NETLIST="$netlist" IPK_SDC="$root/syn/constraint.sdc" sta -no_init -exit "$root/syn/sta_synth.tcl" | tee "$work/sta.rpt"
grep -q "^setup at the slow corner" "$work/sta.rpt" && grep -q "^clk  " "$work/sta.rpt" || { echo "synth: timing report incomplete"; exit 1; }
