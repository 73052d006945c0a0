# Headland-DFE

Headland-DFE is a four-path transmit digital front end for a 5G NR
massive-MIMO radio unit. Each path takes one 16-bit complex sample per
clock, reduces its crest factor by carrier-aware peak cancellation in two
stages, interpolates by two with a half-band filter and predistorts two
samples per clock with an 8-term look-up-table GMP actuator towards its DAC.
One adaptation engine observes the four power amplifiers in turn through a
switched observation receiver and refreshes each path's tables. Everything
runs on one 368.64 MHz clock and targets the ASAP7 PDK.

```
 s_axis_tx[p] -> in slice -> CFR 1 -> CFR 2 -> half-band x2 -> DPD -> out slice -> m_axis_dac[p]
                               ^        ^                        ^  |
                        pulse banks (builder)             LUT banks | capture tap
                                                             ^      v
 s_axis_obs ---> capture -> alignment -> correlation -> Cholesky solver -> LUT load (path p)
 obs_path_sel <- scheduler (EDF) and health monitor
 s_axil / irq <-> register file, counters, interrupt
```

## Features

| Feature | State |
|---|---|
| Four paths, AXI4-Stream in (1 sample/clock) and out (2 samples/clock) | Built, tested bit-exact against the path model |
| Flow control with one advance enable, empty-sample insertion on input gaps, fixed latency | Built and tested |
| Two peak-cancellation stages per path, CORDIC excess, pool of 8 generators, counted hard-clip fallback | Built and tested |
| Composite 48-tap pulse from two carriers weighted by their EVM budgets, shadow settings and commit | Built and tested |
| 23-tap half-band 2x interpolator | Built and tested |
| 8-term GMP actuator, exact magnitude index, double-buffered LUTs, hitless swap at a boundary beat | Built and tested |
| AXI4-Lite register file, counters, interrupt, C register header | Built and tested |
| Adaptation engine: capture, alignment, accumulator, Cholesky solver, EDF scheduler, health monitor | Built and tested; six top-level engine tests still fail (see the known issues) |

## Measured results

The figures below come from `make test` (top-level testbench `hld_tb` and
the unit testbenches) and `make synth`.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Input-to-DAC latency, all paths, with gaps, swaps and commits | at most 128 clocks, fixed, identical | 122 clocks on every path | `hld_tb --test latency` |
| PAPR at 0.01 % CCDF, 40 MHz 256-QAM + 40 MHz QPSK | at most 7.5 dB | 6.47 dB (input 9.65 dB) | `hld_tb --test papr_evm_narrow` |
| EVM, same signal | 3.5 % and 17.5 % budgets | 2.34 % and 9.47 % | `hld_tb --test papr_evm_narrow` |
| PAPR at 0.01 % CCDF, 100 MHz 256-QAM + 40 MHz QPSK | at most 7.5 dB | 6.85 dB (input 9.31 dB) | `hld_tb --test papr_evm_wide` |
| EVM, same signal | 3.5 % and 17.5 % budgets | 3.00 % and 12.90 % | `hld_tb --test papr_evm_wide` |
| ACLR improvement over no predistortion | at least 15 dB per path | 21.7, 9.7, 11.6 and 12.6 dB on paths 0 to 3 (not met on three paths) | `hld_tb --test eng_linearization` |
| Fixed-point NMSE against double precision | within 1 dB | -53.4 against -62.1 dB on path 0 (not met) | `hld_tb --test eng_linearization` |
| Refresh interval, four healthy paths, 32 basis functions | at most 2 ms | 1.953 ms on every path | `hld_tb --test eng_refresh` |
| Solver against `numpy.linalg.lstsq` | agreement | relative error 1e-4 on well-conditioned systems; -99.5 dB extra fit error at the top level | unit test `solver`, `hld_tb --test eng_lstsq` |
| Worst setup slack before placement, slow corner | no negative slack | 1.1 ps (path alone, reset port budget), no failing path | `make synth HLD_TOP=hld_tx_path` |
| Cells of one transmit path | | 504,666 | `make synth HLD_TOP=hld_tx_path` |
| Cells of the adaptation engine, worst setup slack | no negative slack | 757,624 cells, 26.6 ps | `make synth HLD_TOP=hld_engine` |

The full design has not been synthesized as one block, and no layout has
been run. `doc/synthesis.rst` gives the figures per unit.

## Use

The test command is `make test`. CI runs `.ci/run`, which checks the
preinstalled tools, installs the Python packages (numpy, scipy, py3gpp) and
Boost headers when missing, and runs `make lint test elab` and the mutants
of the units listed in `dv/mutants/ci_units.txt`.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural build, the ASAP7 macro build and the build with the bound checkers |
| `make test` | Unit testbenches, model self-tests, the top-level testbench and two of its tests on the ASAP7 macro models, with assertions on and random initial state; a log with an assertion message fails, and tests listed in `dv/known_failing.txt` are reported but do not fail the target |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make mutants` | Runs the mutant table of `dv/mutants/` against the tests named in it, `JOBS` rows at a time |
| `make formal` | SymbiYosys proofs of the stream slices, the AXI4-Lite slave, the pulse pool, the predistortion banks and the scheduler (Top-Level Verification, section 7) |
| `make synth` | OpenROAD flow synthesis on ASAP7 with the RAM macros, `HLD_TOP` selects a unit |

Verilator 5.052, slang, Verible, Yosys with `read_slang` and Icarus 13 are
expected on PATH. All Python packages named by the requirements were
served, so none was replaced.

## Layout of the repository

| Folder | Contents |
|---|---|
| `rtl/` | Verilog-2005 RTL with `.f` file lists, top `hld_dfe_top` |
| `dv/` | Bound checkers, unit testbenches, top-level harness, C++ models, waveform and metric scripts, mutant table |
| `doc/` | Specification, design overview, verification plan, synthesis results, design review, known issues |
| `sw/include/` | Register header `hld_dfe_regs.h` |
| `syn/` | OpenROAD flow configuration and constraints |
| `scripts/` | Test runner, elaboration script, mutant scripts, table generators |

Known issues are listed in `doc/known_issues.rst`.
