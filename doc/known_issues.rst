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
|                                    |                | (``recommended_mild``: -65.2 against     |
|                                    |                | -66.3 dB on path 0, every other path and |
|                                    |                | the hard point within 0.5 dB,            |
|                                    |                | ``closed_loop_nmse``: -60.3 against      |
|                                    |                | -64.6 dB in-loop). The linearization     |
|                                    |                | study of the verification plan traces    |
|                                    |                | most of the gap to the 8-tap             |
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
|                                    |                | to 15 minutes, so                        |
|                                    |                | ``eng_linearization_32`` can reach the   |
|                                    |                | run limit of the coverage build          |
+------------------------------------+----------------+------------------------------------------+
| Layout and gate-level checks       | Partly run     | ``make pnr`` lays out the design unit by |
|                                    |                | unit (``doc/synthesis.rst`` section 4):  |
|                                    |                | nine units are defined, the half-band    |
|                                    |                | interpolator, capture, pulse builder,    |
|                                    |                | scheduler with store, register file,     |
|                                    |                | engine registers, a reduced actuator     |
|                                    |                | with its table macros, and the           |
|                                    |                | crest-reduction generator and CORDIC. No |
|                                    |                | unit has finished routing (rows below).  |
|                                    |                | The correlation                          |
|                                    |                | accumulator, the solver, the alignment,  |
|                                    |                | the crest-reduction stage's own logic    |
|                                    |                | and the stream slices are not laid out,  |
|                                    |                | and the whole design is not laid out in  |
|                                    |                | one piece. The shared modules come from  |
|                                    |                | an option of the slang front end that    |
|                                    |                | its authors call experimental. The       |
|                                    |                | whole-design netlist is not simulated    |
|                                    |                | (next row) and not checked for           |
|                                    |                | equivalence                              |
+------------------------------------+----------------+------------------------------------------+
| Gate-level simulation of the whole | Not run        | Both builds of the whole-design netlist  |
| design                             |                | (the top-level test in Verilator and the |
|                                    |                | reset from X in Icarus) exceed the       |
|                                    |                | shared machine. The attempts, their      |
|                                    |                | memory and the cost per cell are given   |
|                                    |                | in the verification plan, section 11.4.  |
|                                    |                | Both checks ran instead on the routed    |
|                                    |                | half-band filter, pulse generator and    |
|                                    |                | CORDIC, and on eight unit modules taken  |
|                                    |                | out of the whole-design netlist, and     |
|                                    |                | passed with seed 1 (seed 2 in the next   |
|                                    |                | row). The actuator, the correlation      |
|                                    |                | accumulator, the solver and the          |
|                                    |                | alignment were not simulated as          |
|                                    |                | netlists, and no netlist run covers the  |
|                                    |                | connections between the units            |
+------------------------------------+----------------+------------------------------------------+
| Pulse bank valid with entries not  | Weakness       | ``make gls GLS_UNIT=builder GLS_SEED=2`` |
| written since reset                |                | on the whole-design netlist fails:       |
|                                    |                | ``pulse_bank0`` differs from the RTL in  |
|                                    |                | the entries of taps 0 and 1 while        |
|                                    |                | ``null_bank0`` is 0 (1,130 clocks). The  |
|                                    |                | run passes with other initial states, so |
|                                    |                | the bank held entries never written      |
|                                    |                | since the reset. The bench drives        |
|                                    |                | ``commit``, ``bank_in_use`` and          |
|                                    |                | ``sample_index`` at random, which the    |
|                                    |                | path never does, and whether legal       |
|                                    |                | traffic can reach this state is not      |
|                                    |                | known                                    |
+------------------------------------+----------------+------------------------------------------+
| Layout figures of the nine units   | Not measured   | No unit of ``syn/pnr_units.mk`` has      |
|                                    |                | finished routing. The half-band          |
|                                    |                | interpolator and the capture reached     |
|                                    |                | detailed routing, where their runs       |
|                                    |                | ended, and the capture RTL has changed   |
|                                    |                | since. The other seven units were not    |
|                                    |                | started. The timing repair after global  |
|                                    |                | routing found no setup or hold violation |
|                                    |                | in either unit, and on global-route      |
|                                    |                | parasitics the worst setup slack at WC   |
|                                    |                | was 989.9 ps (half-band interpolator)    |
|                                    |                | and 1017.6 ps (capture)                  |
+------------------------------------+----------------+------------------------------------------+
| Predistortion actuator layout      | Weakness       | The actuator is laid out at 2 of its 8   |
| above 40,000 cells                 |                | terms, estimated at about 56,000 cells:  |
|                                    |                | the magnitude roots, the sample pipeline |
|                                    |                | and the term sums do not shrink with the |
|                                    |                | terms, and one term would need a 0-bit   |
|                                    |                | term select. It is the unit that holds   |
|                                    |                | its table macros, so it is kept whole    |
|                                    |                | rather than split into sub-units without |
|                                    |                | macros                                   |
+------------------------------------+----------------+------------------------------------------+
| Crest-reduction stage not laid out | Not run        | No reduction gets the stage (142,158     |
| whole                              |                | cells) below 40,000: its pair sum is     |
|                                    |                | written for 8 generators, and with 2     |
|                                    |                | generators the CORDIC, the sample delay  |
|                                    |                | and the rounding would still leave about |
|                                    |                | 60,000 cells. Its generator and CORDIC   |
|                                    |                | are laid out instead; the stage's own    |
|                                    |                | logic (allocation, sample delay,         |
|                                    |                | contribution sum, rounding) is not       |
+------------------------------------+----------------+------------------------------------------+
| Correlation accumulator not laid   | Not run        | Not attempted. The 16                    |
| out                                |                | multiply-accumulators and 32 basis       |
|                                    |                | generators can be reduced through        |
|                                    |                | ``HLD_CORR_MACS`` and ``HLD_MAX_BASIS``  |
|                                    |                | with their derived widths (guarded in    |
|                                    |                | ``hld_defs.vh``), but the size of the    |
|                                    |                | remaining target unit and                |
|                                    |                | normal-equation store (about 52,000      |
|                                    |                | cells at full size) was not measured, so |
|                                    |                | no reduced size is chosen                |
+------------------------------------+----------------+------------------------------------------+
| Solver not laid out                | Not run        | Not attempted. The solver (107,695 cells |
|                                    |                | in synthesis) is past 40,000 cells and   |
|                                    |                | no reduced size has been chosen. Its     |
|                                    |                | sub-units are the candidates: the front  |
|                                    |                | end, which holds the worst path before   |
|                                    |                | placement, the control, the datapath and |
|                                    |                | the conversion                           |
+------------------------------------+----------------+------------------------------------------+
| Alignment not laid out             | Not run        | Not attempted. Its lag correlator        |
|                                    |                | (135,758 cells) works on 16 lags at a    |
|                                    |                | time, a count fixed inside the module,   |
|                                    |                | so fewer lags (``HLD_CORR_LAGS``) do not |
|                                    |                | shrink it; it needs a size macro for the |
|                                    |                | lags in flight before it can be reduced  |
+------------------------------------+----------------+------------------------------------------+
| CI run time on two cores           | Missed target  | Two attempts were made at the 75-minute  |
|                                    |                | aim. The best, ``taskset -c 0,1 bash     |
|                                    |                | .ci/run`` on a clean clone with an empty |
|                                    |                | HOME while other runs loaded the other   |
|                                    |                | six cores, took 4,276 s (71 minutes):    |
|                                    |                | coverage 4,270 s, mutants 3,268 s on one |
|                                    |                | job, formal 877 s, lint with             |
|                                    |                | elaboration 358 s, side by side, about   |
|                                    |                | 8,460 s of processor time. That commit's |
|                                    |                | mutant copy lacked ``syn/``, so the      |
|                                    |                | ``make lint`` baseline of m25 failed and |
|                                    |                | the stage exited 2. The fix adds about   |
|                                    |                | 200 s of processor time to a stage that  |
|                                    |                | ended 1,000 s before the coverage stage. |
|                                    |                | A passing two-core run of this release   |
|                                    |                | has not been measured. The first attempt |
|                                    |                | took 4,920 s. On four cores this release |
|                                    |                | passed in 2,527 s. The eight-core time   |
|                                    |                | has not been measured                    |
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
| Requests the specification leaves  | Weakness       | These meetings have no stated outcome    |
| open                               |                | and no test: a ``GAIN_REF`` write in the |
|                                    |                | clock the engine latches it, the         |
|                                    |                | ``ENG_DELAY`` kept when a quarantine     |
|                                    |                | clear or mode change meets a capture     |
|                                    |                | that acquires a delay, engine            |
|                                    |                | configuration writes (``ENG_NUM_BASIS``, |
|                                    |                | ``ENG_BASIS``, ``ENG_TERM_CFG``,         |
|                                    |                | ``ENG_MU``, ``ENG_LAMBDA``) during a     |
|                                    |                | job, an ``ENG_SLOT_LEN`` write in the    |
|                                    |                | last clock of a slot, a ``CFR_COMMIT``   |
|                                    |                | or shadow write in the clock of the      |
|                                    |                | switch sample, an engine load into the   |
|                                    |                | bank of a path held in reset, and the    |
|                                    |                | last good window after a path leaves     |
|                                    |                | ADAPT                                    |
+------------------------------------+----------------+------------------------------------------+
| Capture ended in the last six      | Weakness       | The capture checks take 7 clocks, so a   |
| clocks of its slot                 |                | capture that ends with a check in one of |
|                                    |                | the last six clocks of its slot reports  |
|                                    |                | it up to clock 6 of the next slot, after |
|                                    |                | step 1. Step 1 ends the job as an        |
|                                    |                | overrun fault, and the late result then  |
|                                    |                | sets its own outcome and                 |
|                                    |                | ``CAPTURE_INDEX``. A capture-gap,        |
|                                    |                | feedback-loss or saturation fault is     |
|                                    |                | then counted as section 6.6 gives, but   |
|                                    |                | in ADAPT with a candidate applied it     |
|                                    |                | arms no swap back, and the next job      |
|                                    |                | judges the candidate. A no-signal        |
|                                    |                | outcome clears the consecutive-fault     |
|                                    |                | count, while ``FAULT_COUNT``,            |
|                                    |                | ``JOB_FAULT`` and a quarantine keep the  |
|                                    |                | overrun. ``eng_mode_held_edge`` checks   |
|                                    |                | the MONITOR feedback-loss case only      |
+------------------------------------+----------------+------------------------------------------+
| Alignment time in the engine model | Weakness       | The model aligns and judges a capture in |
|                                    |                | the clock in which it ends, so a capture |
|                                    |                | that ends too late in its slot for the   |
|                                    |                | alignment to finish gets its outcome     |
|                                    |                | there instead of an overrun. No test     |
|                                    |                | ends a good capture that late, and       |
|                                    |                | ``eng_mode_held_edge`` ends its late     |
|                                    |                | captures with a fault, which needs no    |
|                                    |                | alignment                                |
+------------------------------------+----------------+------------------------------------------+
| Engine reset phases                | Weakness       | ``eng_reset_engine`` places its          |
|                                    |                | alignment and accumulation resets by the |
|                                    |                | approximate work figures of section 5.6, |
|                                    |                | because no register shows those phases,  |
|                                    |                | and the clock at which alignment ends is |
|                                    |                | not specified. ``ENG_DELAY`` after an    |
|                                    |                | engine reset is checked by               |
|                                    |                | ``eng_delay_hold`` only                  |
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
| Area of the pulse generators       | Weakness       | One transmit path is 502,425 cells, 41 % |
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
