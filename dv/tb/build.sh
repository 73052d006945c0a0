#!/usr/bin/env bash
# ============================================================================
# build.sh : Verilator build of the top-level testbench
# ============================================================================
set -euo pipefail
cd "$(dirname "$0")/../.."

# HLD_TB_BUILD moves the build folder, build/tb by default
build=${HLD_TB_BUILD:-build/tb}

checkers=()
if [[ -f dv/checkers/checkers.f ]]; then
  checkers=(-f dv/checkers/checkers.f)
fi

# models that are present are built in, each announced by a define
models=()
defines=""
for source in dv/model/hld_tx_model.cpp dv/model/hld_double_model.cpp dv/model/hld_engine_model.cpp \
              dv/model/hld_engine_double.cpp dv/model/hld_pa_model.cpp; do
  if [[ -f "$source" ]]; then
    models+=("$source")
  fi
done
[[ -f dv/model/hld_engine_model.cpp ]] && defines+=" -DHLD_TB_HAVE_ENGINE=1"
[[ -f dv/model/hld_engine_double.cpp ]] && defines+=" -DHLD_TB_HAVE_ENGINE_DOUBLE=1"
[[ -f dv/model/hld_pa_model.cpp ]] && defines+=" -DHLD_TB_HAVE_PA=1"

# HLD_TB_MACROS=1 builds the ASAP7 memory macro branch on the macro models
macros=()
if [[ ${HLD_TB_MACROS:-0} == 1 ]]; then
  macros=(+define+HLD_ASAP7_MACROS dv/models/fakeregfile_128x64.v dv/models/fakeram7_2048x39.v)
fi

# HLD_TB_NETLIST names a file list of a gate-level netlist with its cell and
# macro models, built in place of the RTL and the bound checkers
design=(-f rtl/hld_dfe.f "${checkers[@]}")
if [[ -n ${HLD_TB_NETLIST:-} ]]; then
  design=(-f "$HLD_TB_NETLIST")
fi

# HLD_TB_VFLAGS adds Verilator options after all others, such as the output
# grouping and optimisation of the mutant builds
vflags=${HLD_TB_VFLAGS:-}

# The model's clocked code, the harness and the reference models are built
# at -O2 in place of Verilator's default of -Os. The construction code runs
# once per model and is built without optimization, because at -O2 with the
# coverage counters it took over twenty minutes to compile.
optimize=(-MAKEFLAGS OPT_FAST=-O2 -MAKEFLAGS OPT_GLOBAL=-O2 -MAKEFLAGS OPT_SLOW=-O0)

# HLD_COVERAGE=1 adds line, branch and cover property counters
coverage=()
if [[ ${HLD_COVERAGE:-0} == 1 ]]; then
  coverage=(--coverage-line --coverage-user)
fi

# Always a clean build: an incremental one was seen to keep stale RTL
rm -rf "$build/obj"
mkdir -p "$build"
# shellcheck disable=SC2086
verilator --cc --exe --build -j "${JOBS:-$(nproc)}" --assert --x-assign unique --x-initial unique -Wno-fatal \
  "${macros[@]}" "${coverage[@]}" "${optimize[@]}" "${design[@]}" --top-module hld_dfe_top \
  -CFLAGS "-std=c++17 -I$(pwd)/sw/include -I$(pwd)/dv/model -I$(pwd)/dv/tb$defines" \
  dv/tb/*.cpp "${models[@]}" -Mdir "$build/obj" -o hld_tb $vflags
