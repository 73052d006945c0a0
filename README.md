# Headland-DFE

Headland-DFE is a four-path transmit digital front end for a 5G NR
massive-MIMO radio unit. Each path takes one 16-bit complex sample per
clock, reduces its crest factor by carrier-aware peak cancellation in two
stages, interpolates by two with a half-band filter and predistorts two
samples per clock with an 8-term look-up-table GMP actuator towards its DAC.
Everything runs on one 368.64 MHz clock and targets the ASAP7 PDK.

```
 s_axis_tx[p] -> in slice -> CFR 1 -> CFR 2 -> half-band x2 -> DPD -> out slice -> m_axis_dac[p]
                               ^        ^                        ^
                        pulse banks (builder)             LUT banks
 s_axil / irq <-> register file, counters, interrupt
 s_axis_obs, obs_path_sel: adaptation engine (specified, not built)
```

## Features

| Feature | State |
|---|---|
| Four paths, AXI4-Stream in (1 sample/clock) and out (2 samples/clock) | Built and tested |
| Flow control with one advance enable, empty-sample insertion on input gaps, fixed latency | Built and tested |
| Two peak-cancellation stages per path, CORDIC excess, pool of 8 generators, counted hard-clip fallback | Built and tested |
| Composite 48-tap pulse from two carriers weighted by their EVM budgets, shadow settings and commit | Built and tested |
| 23-tap half-band 2x interpolator | Built and tested |
| 8-term GMP actuator, exact magnitude index, double-buffered LUTs, hitless swap at a boundary beat | Built and tested |
| AXI4-Lite register file, counters, interrupt, C register header | Built and tested for the transmit paths |
| Adaptation engine (capture, alignment, correlation, Cholesky solver, EDF scheduler, health monitor) | Specified in doc/interface.rst, not built |

## Measured results

The figures below come from `make test`, which runs the top-level testbench
`hld_tb` among the other runners.

| Figure | Target | Measured | Test |
|---|---|---|---|
| Input-to-DAC latency, all paths, with gaps, swaps and commits | at most 128 clocks, fixed, identical | 122 clocks on every path | `hld_tb --test latency` |
| PAPR at 0.01 % CCDF, 40 MHz 256-QAM + 40 MHz QPSK | at most 7.5 dB | 6.47 dB (input 9.65 dB) | `hld_tb --test papr_evm_narrow` |
| EVM, same signal | 3.5 % and 17.5 % budgets | 2.34 % and 9.47 % | `hld_tb --test papr_evm_narrow` |
| PAPR at 0.01 % CCDF, 100 MHz 256-QAM + 40 MHz QPSK | at most 7.5 dB | 6.85 dB (input 9.31 dB) | `hld_tb --test papr_evm_wide` |
| EVM, same signal | 3.5 % and 17.5 % budgets | 3.00 % and 12.90 % | `hld_tb --test papr_evm_wide` |

The linearization, sharing and refresh targets need the adaptation engine
and are not measured in this release. Synthesis, timing and layout have not
been run yet.

## Use

The test command is `make test`. CI runs `.ci/run`, which installs the
Python packages (numpy, scipy, py3gpp) and runs `make lint test elab`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural build, the ASAP7 macro build and the build with the bound checkers |
| `make test` | Unit testbenches, model self-test and the top-level testbench, with assertions on and random initial state |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | Runs the mutant table of `dv/mutants/` against the tests named in it |
| `make synth` | OpenROAD flow synthesis on ASAP7 with the RAM macros |

Verilator 5.052, slang, Verible, Yosys with `read_slang` and Icarus 13 are
expected on PATH.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL with `.f` file lists, top `hld_dfe_top` |
| `dv/` | Bound checkers, unit testbenches, top-level harness, C++ models, waveform and metric scripts, mutant table |
| `doc/` | Specification, design overview, verification plan, design review, known issues |
| `sw/include/` | Register header `hld_dfe_regs.h` |
| `syn/` | OpenROAD flow configuration and constraints |

Known issues are listed in `doc/known_issues.rst`.
