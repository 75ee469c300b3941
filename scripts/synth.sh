#!/usr/bin/env bash
# Synthesis and timing of one build
set -euo pipefail
build="${1:-large}"
case "$build" in
  large) params="-GNUM_CH=64 -GMAX_SPS=32" ;;
  small) params="-GNUM_CH=8 -GMAX_SPS=16" ;;
  *) echo "synth: unknown build $build"; exit 1 ;;
esac
root="$PWD"
work="$root/build/orfs_$build"
[ -n "${FLOW_HOME:-}" ] || { echo "synth: FLOW_HOME is not set"; exit 1; }
mkdir -p "$work"
echo "synth: yosys through the flow, $build build"
make -C "$FLOW_HOME" DESIGN_CONFIG="$root/syn/config.mk" WORK_HOME="$work" IPK_ROOT="$root" IPK_BUILD="$build" \
  synth >"$work/synth.log" 2>&1 || { tail -30 "$work/synth.log"; echo "synth: FAILED"; exit 1; }
netlist=$(find "$work/results" -name 1_synth.v -o -name 1_2_yosys.v | head -1)
stat_report=$(find "$work/reports" -name synth_stat.txt | head -1)
[ -n "$netlist" ] || { echo "synth: no netlist"; exit 1; }
[ -n "$stat_report" ] || { echo "synth: no statistics report"; exit 1; }
echo "synth: timing with OpenSTA"
IPK_NETLIST="$netlist" IPK_SDC="$root/syn/constraint.sdc" sta -no_init -exit "$root/syn/sta_synth.tcl" | tee "$work/sta.rpt"
grep -q "^setup at the slow corner" "$work/sta.rpt" && grep -q "^clk  " "$work/sta.rpt" || { echo "synth: timing report incomplete"; exit 1; }

echo "synth: cells, flip-flops and tiles per unit"
rm -rf "$work/tree"
verilator --json-only -DSYNTHESIS -Wno-fatal $params -f rtl/ipk.f -f rtl/ipk_macros.f \
  --top-module ipk_demod --Mdir "$work/tree" >"$work/tree.log" 2>&1 \
  || { tail -20 "$work/tree.log"; echo "synth: elaboration for the unit table failed"; exit 1; }
lib="$FLOW_HOME/platforms/asap7/lib/NLDM"
python3 scripts/synth_units.py --netlist "$netlist" --tree "$work/tree/Vipk_demod.tree.json" \
  --stat "$stat_report" --out "$work/units.rpt" \
  "$lib"/asap7sc7p5t_{AO,INVBUF,OA,SIMPLE}_RVT_SS_nldm_*.lib.gz "$lib"/asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib \
  "$lib"/fakeregfile_64x64.lib "$lib"/fakeregfile_128x64.lib
