#!/usr/bin/env bash
# ============================================================================
# build.sh : Verilator build of the top-level testbench
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."

checkers=()
if [[ -f dv/checkers/checkers.f ]]; then
  checkers=(-f dv/checkers/checkers.f)
fi

models=()
for source in dv/model/hld_tx_model.cpp dv/model/hld_double_model.cpp; do
  if [[ -f "$source" ]]; then
    models+=("$source")
  fi
done

mkdir -p build/tb
verilator --cc --exe --build -j 2 --assert --x-assign unique --x-initial unique -Wno-fatal \
  -f rtl/hld_dfe.f "${checkers[@]}" --top-module hld_dfe_top \
  -CFLAGS "-O2 -std=c++17 -I$(pwd)/sw/include -I$(pwd)/dv/model -I$(pwd)/dv/tb" \
  dv/tb/*.cpp "${models[@]}" -Mdir build/tb/obj -o hld_tb
