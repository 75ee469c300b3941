#!/usr/bin/env bash
# Unit testbench runner
set -euo pipefail
unit="$1"
seed="${UNIT_SEED:-1}"
dir="dv/unit/$unit"
out="build/unit/$unit"
coverage=()
if [ "${IPK_COVERAGE:-0}" = 1 ]; then
  out="build/cov/unit/$unit"
  coverage=(--coverage-line --coverage-user)
fi
[ -f "$dir/tb_$unit.sv" ] || { echo "unit $unit: missing $dir/tb_$unit.sv"; exit 1; }
rm -rf "$out/vectors" "$out/zeros" "$out/random"
mkdir -p "$out/vectors"

# Generate vectors
if [ -f "$dir/gen.py" ]; then
  echo "unit $unit: generating vectors"
  python3 "$dir/gen.py" "$out/vectors"
fi

# Build once for both initial states
echo "unit $unit: building"
verilator --binary --timing --assert --x-assign unique --x-initial unique \
  -Wno-fatal -Wno-lint -Wno-style -j 2 "${coverage[@]}" \
  +incdir+rtl +incdir+rtl/decim -f "$dir/files.f" "$dir/tb_$unit.sv" \
  --top-module "tb_$unit" -Mdir "$out/obj" -o "tb_$unit" >"$out/build.log" 2>&1 \
  || { tail -30 "$out/build.log"; echo "unit $unit: build failed"; exit 1; }

# Run in a copy of the vectors so that files written by the testbench can be compared.
# Both runs take the same seed because $urandom in the testbench draws from it. A
# failure from random state alone exits with 3, which the test runner can list.
run() {
  local init="$1" reset="$2" code="$3"
  local start=$SECONDS status=0
  cp -r "$out/vectors" "$out/$init"
  echo "unit $unit: running from $init initial state"
  (cd "$out/$init" && "../obj/tb_$unit" +out="$PWD" "+verilator+rand+reset+$reset" "+verilator+seed+$seed" \
    "+verilator+coverage+file+$PWD/../coverage_$init.dat") \
    2>&1 | tee "$out/run_$init.log" || status=$?
  if [ "$status" -ne 0 ] || ! grep -q "^PASS" "$out/run_$init.log"; then
    echo "unit $unit: FAIL from $init initial state (exit $status)"
    exit "$code"
  fi
  echo "unit $unit: PASS from $init initial state in $((SECONDS - start)) s"
}
run zeros 0 1
run random 2 3

# Compare printed lines without the simulator's closing report, then written files
grep -v "^- " "$out/run_zeros.log" >"$out/print_zeros.txt"
grep -v "^- " "$out/run_random.log" >"$out/print_random.txt"
if ! diff "$out/print_zeros.txt" "$out/print_random.txt" >"$out/print.diff"; then
  head -20 "$out/print.diff"
  echo "unit $unit: FAIL, printed results differ between zero and random initial state"
  exit 3
fi
if ! diff -r "$out/zeros" "$out/random" >"$out/files.diff"; then
  head -20 "$out/files.diff"
  echo "unit $unit: FAIL, written files differ between zero and random initial state"
  exit 3
fi
echo "unit $unit: PASS, same results from zero and random initial state (seed $seed)"
