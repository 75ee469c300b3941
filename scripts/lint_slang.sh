#!/usr/bin/env bash
# Lint both builds with slang
set -euo pipefail
command -v slang >/dev/null || { echo "lint: slang not found"; exit 1; }
for build in large small; do
  if [ "$build" = large ]; then params="-G NUM_CH=64 -G MAX_SPS=32"; else params="-G NUM_CH=8 -G MAX_SPS=16"; fi
  echo "lint: slang, $build build"
  # shellcheck disable=SC2086
  slang --top ipk_demod $params -f rtl/ipk.f -f rtl/ipk_macros.f --error-limit=50 -Wextra
done
