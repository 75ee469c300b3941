#!/usr/bin/env bash
# Build and run one unit testbench: dv/unit/<unit>/tb_<unit>.sv with its files.f
set -euo pipefail
unit="$1"
dir="dv/unit/$unit"
out="build/unit/$unit"
[ -f "$dir/tb_$unit.sv" ] || { echo "unit $unit: missing $dir/tb_$unit.sv"; exit 1; }
mkdir -p "$out"
if [ -f "$dir/gen.py" ]; then
  echo "unit $unit: generating vectors"
  python3 "$dir/gen.py" "$out"
fi
echo "unit $unit: building"
verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
  +incdir+rtl +incdir+rtl/decim -f "$dir/files.f" "$dir/tb_$unit.sv" \
  --top-module "tb_$unit" -Mdir "$out/obj" -o "tb_$unit" >"$out/build.log" 2>&1 \
  || { tail -30 "$out/build.log"; echo "unit $unit: build failed"; exit 1; }
echo "unit $unit: running"
(cd "$out" && "./obj/tb_$unit" +out="$PWD") | tee "$out/run.log"
grep -q "^PASS" "$out/run.log" || { echo "unit $unit: FAIL"; exit 1; }
