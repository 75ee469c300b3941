#!/usr/bin/env bash
# Run the SymbiYosys proofs and report each result
set -uo pipefail

root="$(cd "$(dirname "$0")/.." && pwd)"
out="$root/build/formal"
jobs=(forward:flops forward:macros forward:cover_flops forward:rule_flops forward:rule_macros forward:cover_rule isolation:flops isolation:macros isolation:nofwd_flops isolation:nofwd_macros order:order order:count progress:)
failed=0

# Check the tools first, a missing one fails the run
for tool in sby yosys yosys-smtbmc yices-smt2 bitwuzla verilator; do
  if ! command -v "$tool" >/dev/null 2>&1; then
    echo "formal: $tool not found"
    exit 1
  fi
done

mkdir -p "$out"
cd "$root/dv/formal" || exit 1

for job in "${jobs[@]}"; do
  name="${job%%:*}"
  task="${job#*:}"
  dir="$out/${name}${task:+_$task}"
  label="${name}${task:+ $task}"
  echo "formal: $label running"
  start=$SECONDS
  sby -f -d "$dir" "$name.sby" $task >"$out/${name}${task:+_$task}.log" 2>&1
  seconds=$((SECONDS - start))
  status="$(cat "$dir/status" 2>/dev/null | awk '{print $1}')"
  status="${status:-ERROR}"

  # Report proved, the depth of a bounded check, or the failure
  if [ "$status" = PASS ]; then
    if grep -q "^mode cover" "$dir/config.sby"; then
      result="covered, depth $(sed -n 's/^depth *//p' "$dir/config.sby" | head -1)"
    elif grep -q "successful proof by k-induction\|engine_0 (abc pdr) returned pass" "$dir/logfile.txt"; then
      result="proved"
    else
      result="bounded, depth $(sed -n 's/^depth *//p' "$dir/config.sby" | head -1), no failure"
    fi
  else
    result="$status"
    failed=1
    grep -h "failed assertion\|ERROR" "$dir/logfile.txt" 2>/dev/null | head -3 | sed 's/^/    /'
  fi
  printf 'formal: %-18s %s (%ss)\n' "$label" "$result" "$seconds"
done

# Run the same properties as concurrent SVA in the unit testbenches
cd "$root" || exit 1
for unit in ctx_pipe output; do
  dir="$out/sva/$unit"
  mkdir -p "$dir"
  echo "formal: sva $unit building"
  if ! verilator --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -j 2 \
    +incdir+rtl +incdir+rtl/decim -f "dv/unit/$unit/files.f" dv/sva/ipk_formal_props_sva.sv \
    "dv/unit/$unit/tb_$unit.sv" --top-module "tb_$unit" -Mdir "$dir/obj" -o "tb_$unit" \
    >"$dir/build.log" 2>&1; then
    tail -20 "$dir/build.log"
    echo "formal: sva $unit build failed"
    failed=1
    continue
  fi
  echo "formal: sva $unit running"
  if (cd "$dir" && "./obj/tb_$unit" +out="$dir" >run.log 2>&1) && grep -q "^PASS" "$dir/run.log"; then
    echo "formal: sva $unit PASS"
  else
    grep -i -m5 "error\|fatal" "$dir/run.log" | sed 's/^/    /'
    echo "formal: sva $unit FAIL"
    failed=1
  fi
done

if [ "$failed" -ne 0 ]; then
  echo "formal: FAIL"
  exit 1
fi
echo "formal: PASS"
