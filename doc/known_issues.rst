.. ===========================================================================
.. known_issues.rst : Headland-DFE known issues
.. ===========================================================================

============
Known issues
============

1. List
=======

Every failing test, missed target, unbuilt feature and known weakness of the
current release is listed in the table below with its reason. The failing
tests are also named in ``dv/known_failing.txt``, so ``make test`` reports
them without failing.

+------------------------------------+----------------+------------------------------------------+
| Item                               | Kind           | Reason                                   |
+====================================+================+==========================================+
| Fixed-point NMSE within 1 dB of    | Missed target  | The top-level tests meet the target on   |
| double precision, model closed     |                | every path. The model's own closed loop  |
| loop                               |                | misses it after six refreshes with the   |
|                                    |                | recommended configuration                |
|                                    |                | (``recommended_mild``: -64.2 against     |
|                                    |                | -65.9 dB on path 0 and -61.8 against     |
|                                    |                | -63.2 dB on path 2 at the mild point,    |
|                                    |                | the other paths and the hard point       |
|                                    |                | within 0.5 dB, ``closed_loop_nmse``:     |
|                                    |                | -60.4 against -65.1 dB in-loop). The     |
|                                    |                | linearization study of the verification  |
|                                    |                | plan traces most of the gap to the 8-tap |
|                                    |                | fractional-delay filter, which cannot    |
|                                    |                | follow the half-band images near half    |
|                                    |                | the DAC rate. A 16-tap filter recovered  |
|                                    |                | 0.8 dB only, so no change is decided     |
+------------------------------------+----------------+------------------------------------------+
| ``closed_loop_nmse``,              | Failing test   | Model self-tests of the same NMSE        |
| ``recommended_mild``               |                | target, figures in the row above         |
+------------------------------------+----------------+------------------------------------------+
| Linear residual in the output NMSE | Weakness       | The five-tap fit of the output NMSE      |
|                                    |                | cannot follow the loop delay filter of   |
|                                    |                | the PA model, and leaves a linear        |
|                                    |                | residual that is common to both loops.   |
|                                    |                | On the records of the top-level tests, a |
|                                    |                | 33-tap fit lowers both figures by 0.4 to |
|                                    |                | 1.5 dB at the mild point and by 0.4 to   |
|                                    |                | 4.2 dB with 32 basis functions. It       |
|                                    |                | widens the gaps of                       |
|                                    |                | ``eng_linearization_32`` on paths 1 and  |
|                                    |                | 2 from 0.4 and 0.3 dB to 0.8 and 0.7 dB, |
|                                    |                | and those of the mild point stay within  |
|                                    |                | 0.2 dB. The hard point was not measured  |
|                                    |                | this way                                 |
+------------------------------------+----------------+------------------------------------------+
| Linearization test run time        | Weakness       | Each linearization test needs about 30   |
|                                    |                | slots of 131,000 clocks and runs for 8   |
|                                    |                | to 15 minutes under ``make coverage`` on |
|                                    |                | two cores, so ``eng_linearization_32``   |
|                                    |                | can reach the run limit of the coverage  |
|                                    |                | build. ``eng_linearization_32_hard``     |
|                                    |                | took 506 s under ``make coverage`` on    |
|                                    |                | eight cores, against 494 s of            |
|                                    |                | ``eng_linearization_32``, and was not    |
|                                    |                | timed on two                             |
+------------------------------------+----------------+------------------------------------------+
| Layout of the units                | Missed target  | make pnr lays out 40 units (section 4.2  |
|                                    |                | of the synthesis results). 36 of them    |
|                                    |                | pass every criterion after routing, 18   |
|                                    |                | of those laid out on this release and 18 |
|                                    |                | on earlier RTL that this release leaves  |
|                                    |                | unchanged for them. sched misses hold.   |
|                                    |                | Its flops take input ports through a few |
|                                    |                | gates, and against the 40 ps minimum     |
|                                    |                | input delay the hold repair after clock  |
|                                    |                | tree synthesis stopped at -302.5 ps in a |
|                                    |                | square core at 25 % (a 450 ps clock      |
|                                    |                | insertion delay) and at -229.6 ps in a   |
|                                    |                | core of aspect ratio 1.6 at 40 % with a  |
|                                    |                | raised buffer cap, where the resizer     |
|                                    |                | inserted no more buffers although the    |
|                                    |                | endpoints have over 1,300 ps of setup    |
|                                    |                | slack. Both runs were stopped after that |
|                                    |                | step, so sched has no routed figures.    |
|                                    |                | The layout of regfile on this release    |
|                                    |                | was stopped once by the kernel for       |
|                                    |                | memory in detailed routing and had not   |
|                                    |                | ended at the release, so the RTL mend of |
|                                    |                | its 0.9 ps miss (a floorplan estimate of |
|                                    |                | 432.1 ps of slack on the path, 188.9 ps  |
|                                    |                | before) is not confirmed by a layout.    |
|                                    |                | cfr_stage was stopped in detailed        |
|                                    |                | routing with 13,572 router violations in |
|                                    |                | its second iteration, and align_error    |
|                                    |                | was stopped three times in detailed      |
|                                    |                | routing to free memory, so neither has a |
|                                    |                | result on this release. make pnr         |
|                                    |                | therefore fails                          |
+------------------------------------+----------------+------------------------------------------+
| Crest-reduction stage above 40,000 | Missed target  | No size macro gets the stage below       |
| cells                              |                | 40,000 cells: at 1 of its 8 generators   |
|                                    |                | it still holds 41,124, because its       |
|                                    |                | CORDIC, one generator and its sample     |
|                                    |                | delay do not shrink. Its generator,      |
|                                    |                | CORDIC and pulse pool are units of make  |
|                                    |                | pnr at full size and pass, and the rest  |
|                                    |                | of the stage (sample delay, detection,   |
|                                    |                | clip and rounding) is the stage at 1     |
|                                    |                | generator, the only unit above 40,000    |
|                                    |                | cells. Its first layout was stopped in   |
|                                    |                | detailed routing with 13,572 router      |
|                                    |                | violations at 20 % of the second         |
|                                    |                | iteration                                |
+------------------------------------+----------------+------------------------------------------+
| Wires between the units not laid   | Not run        | Every module that makes a cell is inside |
| out                                |                | a laid-out unit (section 4.2 of the      |
|                                    |                | synthesis results), but the whole design |
|                                    |                | is not laid out in one piece, so the     |
|                                    |                | wires between the units are not. A path  |
|                                    |                | that crosses units is timed whole only   |
|                                    |                | before placement by make synth, and      |
|                                    |                | after routing only at the ports of each  |
|                                    |                | unit against the budget of the SDC. That |
|                                    |                | budget assumes a unit registers each     |
|                                    |                | port on one side. The owner select of    |
|                                    |                | the top (hld_dfe_top_write_select) and   |
|                                    |                | the cache vector select of the solver    |
|                                    |                | (hld_eng_solver_select) are              |
|                                    |                | combinational from their inputs to their |
|                                    |                | outputs, so a path through them runs     |
|                                    |                | through three units, each held to its    |
|                                    |                | own budget                               |
+------------------------------------+----------------+------------------------------------------+
| Gate-level simulation of the whole | Not run        | Both builds of the whole-design netlist  |
| design                             |                | (the top-level test in Verilator and the |
|                                    |                | reset from X in Icarus) exceed the       |
|                                    |                | shared machine. The attempts, their      |
|                                    |                | memory and the cost per cell are given   |
|                                    |                | in the verification plan, section 11.4.  |
|                                    |                | Both checks ran instead on the routed    |
|                                    |                | netlists of the current RTL of 30 units  |
|                                    |                | with no mismatch and every control       |
|                                    |                | output known from the first clock: the   |
|                                    |                | 17 of the earlier releases,              |
|                                    |                | align_buffer, corr_control,              |
|                                    |                | engine_control, solver_select,           |
|                                    |                | path_control, slice_in, slice_out,       |
|                                    |                | write_select and align_seq on seeds 1 to |
|                                    |                | 3, and align_peak, align_gain,           |
|                                    |                | align_divider and corr_target on seed 1. |
|                                    |                | The ram unit passes against the RTL and  |
|                                    |                | fails the reset check, because its one   |
|                                    |                | output is not reset. corr_gen, corr_mac, |
|                                    |                | corr_stream, cfr_pool and align_mul pass |
|                                    |                | their layouts but were not checked on    |
|                                    |                | their routed netlists. No netlist run    |
|                                    |                | covers the connections between the units |
+------------------------------------+----------------+------------------------------------------+
| Pulse bank valid with entries not  | Weakness       | The whole-design netlist of the earlier  |
| written since reset                |                | RTL failed ``make gls GLS_UNIT=builder   |
|                                    |                | GLS_SEED=2``, because a switch sample    |
|                                    |                | reached during a build spread the        |
|                                    |                | entries over both banks and marked valid |
|                                    |                | a bank whose first taps were never       |
|                                    |                | written since the reset (DR-27). The     |
|                                    |                | path never produces that traffic, but    |
|                                    |                | the builder now holds its target bank    |
|                                    |                | through a build and marks the first item |
|                                    |                | of a tap by a flag, and ``unit/builder`` |
|                                    |                | covers both with random initial states.  |
|                                    |                | The routed netlist of the new builder    |
|                                    |                | passes seeds 1 to 3 and the reset check. |
|                                    |                | The random stimulus of the gate-level    |
|                                    |                | bench still drives ``commit``,           |
|                                    |                | ``bank_in_use`` and ``sample_index`` in  |
|                                    |                | ways the path never does                 |
+------------------------------------+----------------+------------------------------------------+
| Verilog cell models in Verilator   | Weakness       | With the platform's Verilog cell models, |
|                                    |                | Verilator updated the flip-flops of the  |
|                                    |                | builder's product pipeline in the wrong  |
|                                    |                | order (73,801 mismatches against the     |
|                                    |                | RTL, none with the Liberty cell views),  |
|                                    |                | so the gate-level checks in Verilator    |
|                                    |                | take the Liberty views and Icarus keeps  |
|                                    |                | the Verilog models                       |
+------------------------------------+----------------+------------------------------------------+
| CI run time on two cores           | Not measured   | A run on two cores has not been measured |
|                                    |                | on this release. On six cores of the     |
|                                    |                | 8-core machine, beside layouts of other  |
|                                    |                | units, .ci/run passed on a clean clone   |
|                                    |                | with an empty HOME in 3,003 s with       |
|                                    |                | 14,255 s of processor time (coverage     |
|                                    |                | 12,213 s, mutants 1,586 s, formal 381 s, |
|                                    |                | lint with elaboration 75 s). Divided     |
|                                    |                | over two cores that is about 119         |
|                                    |                | minutes, at the CI limit of 120 and      |
|                                    |                | above the target of 75. The processor    |
|                                    |                | time of the previous release, measured   |
|                                    |                | with nothing else running, was 11,755 s, |
|                                    |                | so part of the rise comes from the       |
|                                    |                | layouts sharing the machine, and the six |
|                                    |                | new top-level tests add about 40 s of    |
|                                    |                | plain run time                           |
+------------------------------------+----------------+------------------------------------------+
| Mutant m09 waived                  | Weakness       | The fault changes a reset value that     |
|                                    |                | only empty beats read, so no test can    |
|                                    |                | kill it. It is not proved, because that  |
|                                    |                | needs an invariant across the whole      |
|                                    |                | actuator pipeline                        |
+------------------------------------+----------------+------------------------------------------+
| Mutant m25 killed by lint only     | Weakness       | The second driver of ``wide_reg[16]`` is |
|                                    |                | ordered before the original by           |
|                                    |                | Verilator, so no simulation sees it.     |
|                                    |                | ``make lint`` kills it with warnings on  |
|                                    |                | the body of the mutated loop rather than |
|                                    |                | on its line, which the check rule of the |
|                                    |                | mutant table accepts for a line that     |
|                                    |                | opens a block                            |
+------------------------------------+----------------+------------------------------------------+
| Formal abstractions                | Weakness       | The crest reduction proof uses 5-bit     |
|                                    |                | samples and held thresholds. The         |
|                                    |                | scheduler proof cuts the release units   |
|                                    |                | and the coefficient store, uses 8- and   |
|                                    |                | 12-clock slots, is bounded at 24 clocks  |
|                                    |                | and models held software requests but no |
|                                    |                | armed software swap                      |
+------------------------------------+----------------+------------------------------------------+
| Alignment end clock without margin | Weakness       | The slowest alignment path (a latched    |
|                                    |                | gain after 26 scaling shifts, a late     |
|                                    |                | error write-back and a logarithm of 47   |
|                                    |                | shifts) is reachable, and the unit case  |
|                                    |                | ``slow_all`` of ``unit/align`` drives    |
|                                    |                | it. It enters the end wait one clock     |
|                                    |                | before the end clock, so the padding     |
|                                    |                | leaves no clock to spare, and the        |
|                                    |                | decision clock has none either. Any      |
|                                    |                | clock added to that path fails           |
|                                    |                | ``done_in_fixed_clock`` of               |
|                                    |                | ``hld_align_chk`` in ``slow_all``        |
+------------------------------------+----------------+------------------------------------------+
| Accumulation clocks taken from the | Weakness       | The accumulation clocks ``C(N)`` of      |
| design                             |                | section 6.3 of the specification were    |
|                                    |                | measured on the RTL. The model self-test |
|                                    |                | now checks every value against a count   |
|                                    |                | of whole passes over the window in the   |
|                                    |                | pass order that section 6.3 states (at   |
|                                    |                | least the passes and the target sweeps,  |
|                                    |                | and less than one sweep above the        |
|                                    |                | count). The clocks of a pass beyond the  |
|                                    |                | window and the latency at either end are |
|                                    |                | not stated, so the exact values are not  |
|                                    |                | derived independently                    |
+------------------------------------+----------------+------------------------------------------+
| Engine reset phases of the solve   | Weakness       | The specification gives no clocks for    |
| slot                               |                | the solve, the conversion and the load.  |
|                                    |                | ``eng_reset_solve_slot`` and             |
|                                    |                | ``eng_reset_load_end`` measure them on   |
|                                    |                | the design through ``JOB_STATUS``        |
|                                    |                | (committed in the load-end clock,        |
|                                    |                | section 5.7), the conversion-fault       |
|                                    |                | report and the busy bit of               |
|                                    |                | ``ENG_STATUS``, and pass them to the     |
|                                    |                | model, which then keeps what ended       |
|                                    |                | before a reset. The conversion-fault     |
|                                    |                | clocks were measured for an overflow of  |
|                                    |                | bin 63 only. A reset in a solve slot     |
|                                    |                | with a solver fault or a blocked load,   |
|                                    |                | which have no measured clocks, makes the |
|                                    |                | model fail rather than guess. The model  |
|                                    |                | publishes the outcome of a solve slot at |
|                                    |                | its end, so a ``JOB_STATUS`` read in a   |
|                                    |                | solve slot that a reset cuts is compared |
|                                    |                | with the old value only. A refresh       |
|                                    |                | reports its solve end after its load, so |
|                                    |                | a reset among its measured load-end      |
|                                    |                | clocks leaves the solve window open      |
|                                    |                | between the old and the new vector. The  |
|                                    |                | clock of a conversion fault also depends |
|                                    |                | on the job before it (near slot clock    |
|                                    |                | 150 after a load and 290 after a fault   |
|                                    |                | at two basis functions), so the reset    |
|                                    |                | tests place their resets away from the   |
|                                    |                | fault by the clocks of the kind they     |
|                                    |                | measured                                 |
+------------------------------------+----------------+------------------------------------------+
| Smallest slot length               | Weakness       | A slot is at least 64 clocks (section    |
|                                    |                | 6.1). ``eng_short_slot`` and             |
|                                    |                | ``unit/sched`` cover lengths below that. |
|                                    |                | The random register tests still write    |
|                                    |                | 1000 in place of an ``ENG_SLOT_LEN`` of  |
|                                    |                | 0, and the slot-length branch of         |
|                                    |                | ``hld_eng_config_chk`` below 64 runs     |
|                                    |                | only in ``eng_short_slot``               |
+------------------------------------+----------------+------------------------------------------+
| Receiver coupling in twin runs     | Weakness       | The harness receiver leaks the previous  |
|                                    |                | path into the next capture at about      |
|                                    |                | 1e-12 of full scale with its default     |
|                                    |                | 120-sample transient, which can flip an  |
|                                    |                | observed LSB. ``eng_random`` uses a      |
|                                    |                | 60-sample transient, which leaves no     |
|                                    |                | trace. ``eng_isolation`` and             |
|                                    |                | ``eng_late_swap`` keep the default       |
+------------------------------------+----------------+------------------------------------------+
| Area of the pulse generators       | Weakness       | One transmit path is 493,565 cells, 42 % |
|                                    |                | of it in the 16 pulse generators         |
+------------------------------------+----------------+------------------------------------------+
| PAPR at the 0.01 % point           | Weakness       | The measured point rests on about 20     |
|                                    |                | samples of each 60,000-sample run, about |
|                                    |                | 0.1 dB of statistical spread, one seed   |
+------------------------------------+----------------+------------------------------------------+
| EVM method                         | Weakness       | EVM is the in-band error against the     |
|                                    |                | input, filtered to each carrier. The     |
|                                    |                | carriers are not demodulated             |
+------------------------------------+----------------+------------------------------------------+
| Inactive bank after a cut load     | Weakness       | After an engine reset in a load, the     |
|                                    |                | inactive bank may hold part of a set     |
|                                    |                | (section 3.1). The model keeps the old   |
|                                    |                | bank instead of marking it unknown. No   |
|                                    |                | test reads or swaps that bank before the |
|                                    |                | next starting-vector load rewrites it,   |
|                                    |                | so no test can see the difference        |
+------------------------------------+----------------+------------------------------------------+
| No basis function in ADAPT         | Weakness       | With ``ENG_NUM_BASIS`` 0 an ADAPT path   |
|                                    |                | loads an empty set, the actuator sends   |
|                                    |                | zeros (section 4.4) and the job ends     |
|                                    |                | with feedback loss, while the model ends |
|                                    |                | the load with a solver fault. The        |
|                                    |                | specification does not decide this case, |
|                                    |                | so ``eng_work_slot_every_n`` runs the 0  |
|                                    |                | case in MONITOR                          |
+------------------------------------+----------------+------------------------------------------+
| ``CAPTURE_INDEX`` after an overrun | Weakness       | Section 6.2 keeps ``CAPTURE_INDEX`` when |
|                                    |                | a job ends as an overrun. In runs with   |
|                                    |                | slots of 300 and 1,000 clocks, where the |
|                                    |                | capture window had started, the model    |
|                                    |                | set it and the design kept its value. No |
|                                    |                | test in the suite reaches this case, and |
|                                    |                | the model is not yet fixed               |
+------------------------------------+----------------+------------------------------------------+
| Early switch during a build        | Weakness       | The builder now holds its target bank    |
|                                    |                | through a build, so a switch sample      |
|                                    |                | reached during a build (which the path   |
|                                    |                | never produces, section 4.2) no longer   |
|                                    |                | spreads the entries over both banks.     |
|                                    |                | After such a switch ``cfr_active`` stays |
|                                    |                | 0 once the target completes, which the   |
|                                    |                | specification does not cover and         |
|                                    |                | ``a_cfr_active`` of ``hld_builder_chk``  |
|                                    |                | would report                             |
+------------------------------------+----------------+------------------------------------------+
| Solve slot timing in the model     | Weakness       | The engine model gives a refresh no      |
|                                    |                | clocks in its solve slot and commits     |
|                                    |                | every solvable refresh whatever the slot |
|                                    |                | length, so a refresh that overruns only  |
|                                    |                | because its solve slot is short would be |
|                                    |                | predicted wrongly. The tests keep the    |
|                                    |                | solve slot long enough, and              |
|                                    |                | ``eng_solve_at_slot_end`` ends the job   |
|                                    |                | about 20 clocks before the boundary      |
+------------------------------------+----------------+------------------------------------------+
| Solve start margin of a save       | Weakness       | A save that runs on past a slot boundary |
|                                    |                | ends by clock 130 of the next slot, and  |
|                                    |                | the next solve must not write its solved |
|                                    |                | vector before then. The first entry of a |
|                                    |                | solve was measured at 161 clocks after   |
|                                    |                | its start on the solver unit bench (one  |
|                                    |                | basis function, no normal-equation       |
|                                    |                | latency), which is not a stated bound.   |
|                                    |                | ``a_save_source_held`` of                |
|                                    |                | ``hld_sched_store_chk`` fails a run that |
|                                    |                | breaks it                                |
+------------------------------------+----------------+------------------------------------------+
| Solve window in the model after an | Weakness       | The model shows the solved vector of a   |
| engine reset that follows a        |                | refresh that ended before an engine      |
| refresh                            |                | reset from the first clock of the reset, |
|                                    |                | while the design moves the window when   |
|                                    |                | the store of the vector ends, up to 130  |
|                                    |                | clocks later. The model therefore allows |
|                                    |                | the old word of each entry until the     |
|                                    |                | window next changes, and only            |
|                                    |                | ``eng_reset_save`` checks that two       |
|                                    |                | agreeing passes return the new vector    |
|                                    |                | whole                                    |
+------------------------------------+----------------+------------------------------------------+
| Load end of a starting vector in   | Weakness       | The specification gives no clock for the |
| the reset tests                    |                | load end of a starting vector, so        |
|                                    |                | ``eng_reset_load_end``,                  |
|                                    |                | ``eng_reset_load_end_windows`` and       |
|                                    |                | ``eng_reset_window_random`` date it by   |
|                                    |                | passes without a reset. At two basis     |
|                                    |                | functions it falls about 3,100 clocks    |
|                                    |                | into the solve slot after a load and     |
|                                    |                | 3,232 after a conversion fault. The      |
|                                    |                | model allows either vector for a reset   |
|                                    |                | inside the measured range, where only    |
|                                    |                | the tests' own check that both windows   |
|                                    |                | show one vector decides, and             |
|                                    |                | ``eng_reset_load_end_windows`` assumes   |
|                                    |                | every pass takes the same clocks         |
+------------------------------------+----------------+------------------------------------------+
| Release test at the wrap of the    | Weakness       | ``ENG_SLOT_INDEX`` is 32 bits, and the   |
| slot count                         |                | interface specification gives no release |
|                                    |                | outcome once the slot count passes 2^32  |
|                                    |                | - 1, which slots of the 64-clock minimum |
|                                    |                | reach about 745 s after the engine       |
|                                    |                | reset. No test runs that long            |
+------------------------------------+----------------+------------------------------------------+
| Random reset probe of the windows  | Weakness       | ``eng_reset_window_random`` places no    |
|                                    |                | reset inside a conversion fault, because |
|                                    |                | the model cannot place one against it,   |
|                                    |                | and reaches the load-end clock itself in |
|                                    |                | some seeds only. After a reset on either |
|                                    |                | side of a load end the model keeps one   |
|                                    |                | other vector per window, so in 2 to 39   |
|                                    |                | of 48 rounds per seed a window is        |
|                                    |                | checked against the vector the probe     |
|                                    |                | last read whole rather than against the  |
|                                    |                | model                                    |
+------------------------------------+----------------+------------------------------------------+
| Window read sampling clock         | Weakness       | The specification does not give the      |
|                                    |                | clock in which a read of the solve       |
|                                    |                | window samples the store within its 2 to |
|                                    |                | 64 clocks. The tests accept a word of    |
|                                    |                | any vector that the window may show      |
|                                    |                | between the AR handshake and ``rvalid``  |
+------------------------------------+----------------+------------------------------------------+
| Random starting-vector probe       | Weakness       | ``eng_start_fault_random`` puts only     |
|                                    |                | faulting starting vectors into solve     |
|                                    |                | slots shorter than the work of a         |
|                                    |                | dispatch slot, because the model gives   |
|                                    |                | the solve slot no clocks (solve slot     |
|                                    |                | timing row), places engine resets only   |
|                                    |                | in the copies of vectors that convert,   |
|                                    |                | because the model cannot place a reset   |
|                                    |                | against a conversion fault, and runs no  |
|                                    |                | refresh                                  |
+------------------------------------+----------------+------------------------------------------+
| Unwritten coefficient store words  | Weakness       | The specification-only reference accepts |
| in the specification-only          |                | any value for a word of the coefficient  |
| reference                          |                | store that has not been written since    |
|                                    |                | ``rst_n``, although section 5.7 gives 0  |
+------------------------------------+----------------+------------------------------------------+
| Owner select of the table write    | Weakness       | A fault that selects the predistortion   |
| strobe                             |                | table write strobe of a path by          |
|                                    |                | engine_owns_next instead of engine_owns  |
|                                    |                | in the owner select of the top was not   |
|                                    |                | caught by any top-level test             |
|                                    |                | (eng_mode_bank_write,                    |
|                                    |                | eng_mode_write_edge, eng_reset_arm_clock |
|                                    |                | and eng_reset_load_end_windows were      |
|                                    |                | tried). It may not be observable at the  |
|                                    |                | ports, which has not been shown          |
+------------------------------------+----------------+------------------------------------------+
| Mutants m10 and m30 after the      | Weakness       | The write refusal of hld_path_regs was   |
| split refusal                      |                | split into a part from the decode and    |
|                                    |                | registers and a part from the late       |
|                                    |                | ports. m10 and m30 keep their operators  |
|                                    |                | on the lines that now do the job, but no |
|                                    |                | single line reproduces their old effect. |
|                                    |                | m10 now also refuses a table write while |
|                                    |                | a swap request is in flight and          |
|                                    |                | DPD_WRITE_BLOCKED is low. m30 now also   |
|                                    |                | fires on refused and read-only writes of |
|                                    |                | other kinds, and no longer while a swap  |
|                                    |                | is in flight or armed or the engine      |
|                                    |                | takes the path                           |
+------------------------------------+----------------+------------------------------------------+
