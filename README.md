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

## Release

This release is not yet 1.0. Every feature is built and tested at the top
level. `make synth` times the whole design of this release with no failing
setup path before placement (worst slack 883.8 ps). `make pnr` lays out
the design unit by unit (see Layout below) and still fails: 36 of its 40
units pass every criterion after routing, `sched` misses hold after clock
tree synthesis by 229.6 ps at WC in its second layout, and the layouts of
`regfile`, `cfr_stage` and `align_error` on this release did not reach the
end. The whole-design netlist is too large for gate-level simulation on the
build machine (see the known issues).

## Layout

`make pnr` lays out the design with the stock OpenROAD flow on ASAP7 from
one `syn/config.mk` and one `syn/constraints.sdc`, unit by unit, because
the design holds about 2.8 million cells. The 40 units are listed in
`syn/pnr_units.mk` and in section 4.2 of `doc/synthesis.rst`. Every module
that makes a cell sits inside one unit. The modules that hold the units
(`hld_dfe_top`, `hld_tx_path`, `hld_engine`, `hld_eng_align`,
`hld_eng_corr` and `hld_eng_solver`) contain only instances and wires, and
their own logic is a unit of its own. Units below 40,000 cells are laid out
at full size. Four are laid out at reduced sizes through the size macros of
`rtl/include/hld_defs.vh`: the predistortion actuator at 1 of its 8 terms,
the solver datapath at 2 of its 32 basis entries, the lag correlator at 2
of the 16 lags it works on at a time, and the crest-reduction stage at 1 of
its 8 generators, which still holds 41,124 cells. The wires between the
units are not laid out. `make pnr` runs the units one after another and
fails when a unit misses a criterion; a unit took 3 to 95 minutes on two to
four cores, so the whole run takes many hours. `PNR_UNITS` selects units.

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
| Adaptation engine: capture, alignment with a held loop delay per path, accumulator, Cholesky solver with regularization centred on the applied set, EDF scheduler, health monitor | Built and tested; the fixed-point NMSE target is met at the top level and missed in two model self-tests (see the known issues) |
| Mode changes that wait for swaps armed or held by the old owner, writes in the clock of a change judged by the new mode, whole-vector read of the last good window | Built and tested |
| Requests of software and engine on one register, bank or store decided in the specification: engine configuration taken per job, slot length taken at the boundary, `GAIN_REF` latch against writes, held delay against `QUARANTINE_CLEAR`, commit writes in the switch clock, loads into a path held in reset, last good window outside ADAPT | Built and tested, each in the deciding clock and the clocks beside it |
| Fixed job timing of the engine (alignment end 13,628 clocks after the capture end, accumulation end a stated count later), capture results at the end of a slot kept with their own class, slots of at least 64 clocks | Built and tested |
| Layout unit by unit with the OpenROAD flow (`make pnr`), every module that makes a cell inside one of 40 units, reduced sizes through the shared header | Flow built; 36 of 40 units laid out and passing, `sched` missing hold, three units without a result on this release (`doc/synthesis.rst` section 4.3) |
| Gate-level checks of netlists against the RTL and from unknown state (`make gls`, `make gls-reset`) | Built; run on the routed netlists of the laid-out units, not on the whole design (see the known issues) |

## Measured results

The figures below were measured on this release by the make target or
top-level test named in the last column. `hld_tb --test NAME` runs inside
`make test`. The linearization figures use the recommended configuration
of the specification (section 6.9: 24 basis functions, `ENG_LAMBDA` 64)
after six refreshes.

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Input-to-DAC latency, all paths, with gaps, swaps and commits | at most 128 clocks, fixed, identical | 122 clocks on every path | `hld_tb --test latency` |
| PAPR at 0.01 % CCDF, 40 MHz 256-QAM + 40 MHz QPSK | at most 7.5 dB | 6.47 dB (input 9.65 dB) | `hld_tb --test papr_evm_narrow` |
| EVM, same signal | 3.5 % and 17.5 % budgets | 2.34 % and 9.47 % | `hld_tb --test papr_evm_narrow` |
| PAPR at 0.01 % CCDF, 100 MHz 256-QAM + 40 MHz QPSK | at most 7.5 dB | 6.85 dB (input 9.31 dB) | `hld_tb --test papr_evm_wide` |
| EVM, same signal | 3.5 % and 17.5 % budgets | 3.00 % and 12.90 % | `hld_tb --test papr_evm_wide` |
| ACLR improvement over no predistortion, mild point (ACLR -44 to -47 dBc without) | at least 15 dB per path | 26.0, 26.0, 27.0 and 23.7 dB on paths 0 to 3 | `hld_tb --test eng_linearization` |
| ACLR improvement, hard point (ACLR -29 to -33 dBc without) | at least 15 dB per path | 27.1, 24.8, 26.0 and 28.3 dB | `hld_tb --test eng_linearization_hard` |
| ACLR improvement, mild point, 32 basis functions | at least 15 dB per path | 26.6, 28.2, 27.5 and 24.3 dB | `hld_tb --test eng_linearization_32` |
| ACLR improvement, hard point, 32 basis functions | at least 15 dB per path | 28.4, 26.1, 27.2 and 28.7 dB | `hld_tb --test eng_linearization_32_hard` |
| Fixed-point against double-precision NMSE, mild point | within 1 dB | -60.2 against -60.7 dB on path 0, gaps of 0.3 to 0.6 dB on the four paths | `hld_tb --test eng_linearization` |
| Fixed-point against double-precision NMSE, hard point | within 1 dB | -51.9 against -52.1 dB on path 0, gaps of -0.1 to 0.2 dB | `hld_tb --test eng_linearization_hard` |
| Fixed-point against double-precision NMSE, mild point, 32 basis functions | within 1 dB | -59.6 against -59.8 dB on path 0, gaps of 0.0 to 0.5 dB | `hld_tb --test eng_linearization_32` |
| Fixed-point against double-precision NMSE, hard point, 32 basis functions | within 1 dB | -52.5 against -52.7 dB on path 0, gaps of -0.1 to 0.2 dB | `hld_tb --test eng_linearization_32_hard` |
| Held loop delay: kept across captures, re-acquired after a step | | `ENG_DELAY` equal to the model on every capture | `hld_tb --test eng_delay_hold` |
| Refresh interval, four healthy paths, 32 basis functions | at most 2 ms | 1.953 ms on every path | `hld_tb --test eng_refresh` |
| Healthy paths: deadline misses and refresh interval | none, at most 2 ms | checked in every top-level test with healthy paths, none failed the check | every `hld_tb` test |
| Isolation: other paths bit-identical to a twin run without the injected events | bit-identical | identical on eight seeds | `hld_tb --test eng_random`, `eng_late_swap` |
| Solver against `numpy.linalg.lstsq` | agreement | extra fit error -98.3 dB (lambda 0) and -108.2 dB (lambda 200) | `hld_tb --test eng_lstsq` |
| RTL line and branch coverage | at least 90 % each | 99.6 % of line points, 99.1 % of branch points, 63 of 63 cover points, with the runs marked `plain` in `dv/tb/long_runs.txt` built without counters | `make coverage` |
| Formal proofs | every proof passes | 19 of 19 tasks pass (k-induction or proof where the table of the verification plan says so, the scheduler bounded at 24 clocks) | `make formal` |
| Mutants run in CI | every row killed, proved equivalent or waived (at most two) | 36 rows of 9 units: 31 killed (m25 by `make lint`), 4 proved equivalent by proofs that the target runs, 1 waived (m09); m28 left the table because synthesis refuses it | `make mutants` as `.ci/run` calls it |
| Whole-design synthesis at the WC corner | no failing setup path before placement | worst setup slack 883.8 ps, 2,773,046 cells, 386,619.5 um^2 | `make synth` |
| Layout after routing: every net routed, no router violation, no negative setup or hold slack at WC and BC | every unit | 36 of 40 units pass; `sched` misses hold by 229.6 ps at WC after clock tree synthesis (second layout, not routed); `regfile`, `cfr_stage` and `align_error` have no result on this release; `solver_select` passes with 9.1 ps and `eng_regs` with 0.5 ps of setup slack at WC | `make pnr PNR_UNITS=...` |
| Routed netlists against the RTL and from X | bit-exact outputs, control outputs known from reset | the routed netlists of 30 units and `ram`: no mismatch on seed 1 (ten units of this release on seeds 1 to 3), every control output known from the first clock; `ram` fails the reset check because its one output is not reset, and `corr_gen`, `corr_mac`, `corr_stream`, `cfr_pool` and `align_mul` were not checked | `make gls GLS_UNIT=...`, `make gls-reset GLS_UNIT=...` |
| CI run time, eight cores | about half an hour | not measured alone on this release; 3,003 s (50 min), passed, on six of the eight cores beside layouts, on a clean clone with an empty HOME | `env -i HOME=... PATH=... CI=true bash .ci/run` under `taskset -c 0-5` |
| CI run time, two cores | under 75 minutes (CI limit 120) | not measured on this release (see the known issues) | the same command under `taskset -c 0,1` |

## Use

The test command is `make test`. CI runs `.ci/run`, which checks the
preinstalled tools, installs the Python packages (numpy, scipy, py3gpp) and
Boost headers when missing, and then runs four stages side by side, each
with its log in `build/ci`: `make lint elab`, `make coverage` (which runs
`make test` once, with coverage counters on every run except those marked
`plain` in `dv/tb/long_runs.txt`, and fails wherever `make test` fails),
`make formal` and the mutants of the units listed in
`dv/mutants/ci_units.txt` with their equivalence proofs. CI fails when any
stage fails.

| Target | What it does |
|---|---|
| `make lint` | Verilator `-Wall` and slang on the behavioural build, the ASAP7 macro build and the build with the bound checkers |
| `make test` | Unit testbenches, model self-tests, the top-level testbench and two of its tests on the ASAP7 macro models, with assertions on and random initial state; a log with an assertion message fails, and tests listed in `dv/known_failing.txt` are reported but do not fail the target |
| `make coverage` | `make test` built with line, branch and user coverage, then a report per unit that fails below 90 % of lines or branches or on a missed cover point |
| `make elab` | Yosys reads the whole design and checks for latches, combinational loops, undriven and multiply driven nets |
| `make formal` | SymbiYosys proofs of the stream slices, the AXI4-Lite slave, the pulse pool, the predistortion banks, the scheduler and the event counter |
| `make mutants` | Runs the mutant table of `dv/mutants/` against the tests named in it, `JOBS` rows at a time, and the equivalence proofs named in its waivers |
| `make synth` | OpenROAD flow synthesis of the whole design on ASAP7 with the RAM macros, then cells, area and worst paths of each unit; `HLD_TOP` selects a unit |
| `make pnr` | OpenROAD flow layout (floorplan to routing) of each of the 40 units of `syn/pnr_units.mk` on ASAP7, reduced units with their size defines, then cells, area, utilization, worst setup and hold slack at WC and BC, router violations and unrouted nets per unit; `PNR_UNITS` selects units, not run in CI |
| `make gls` | The top-level test `GLS_TEST` (`reg_access`) on the whole-design netlist of `make synth` in Verilator with the ASAP7 cells (Liberty views), its port trace compared with that of the RTL run; with `GLS_UNIT`, the unit's routed netlist against its RTL under random stimulus, every output in every clock; not run in CI |
| `make gls-reset` | The netlist started from X in Icarus with the ASAP7 cell models, every control output known and the handshake outputs low from the first reset edge; `GLS_UNIT` as for `make gls`; not run in CI |

Verilator 5.052, slang, Verible, Yosys with `read_slang`, SymbiYosys with
Yices and Icarus 13 are expected on PATH. All Python packages named by the
requirements were served, so none was replaced.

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
