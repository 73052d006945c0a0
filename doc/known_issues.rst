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
|                                    |                | to 15 minutes, so                        |
|                                    |                | ``eng_linearization_32`` can reach the   |
|                                    |                | run limit of the coverage build          |
+------------------------------------+----------------+------------------------------------------+
| Layout of the units                | Partly run     | ``make pnr`` defines 30 units (section   |
|                                    |                | 4.2 of the synthesis results). On this   |
|                                    |                | release 9 of them were laid out, and     |
|                                    |                | each passes every criterion:             |
|                                    |                | ``halfband``, ``capture``, ``actuator``, |
|                                    |                | ``cfr_gen``, ``cfr_cordic``,             |
|                                    |                | ``corr_ne``, ``solver_front``,           |
|                                    |                | ``solver_conv``, ``align_lag``.          |
|                                    |                | ``corr_stream``, ``cfr_pool`` had not    |
|                                    |                | finished routing when this release was   |
|                                    |                | made. The other 19 were not started, for |
|                                    |                | lack of time on the shared machine,      |
|                                    |                | where a unit took 20 to 80 minutes:      |
|                                    |                | ``builder``, ``sched``, ``regfile``,     |
|                                    |                | ``eng_regs``, ``cfr_stage``,             |
|                                    |                | ``corr_target``, ``corr_mac``,           |
|                                    |                | ``corr_gen``, ``solver_control``,        |
|                                    |                | ``solver_reader``, ``solver_datapath``,  |
|                                    |                | ``align_filter``, ``align_error``,       |
|                                    |                | ``align_peak``, ``align_gain``,          |
|                                    |                | ``align_seq``, ``align_mul``,            |
|                                    |                | ``align_hold``, ``align_log``. The       |
|                                    |                | routed figures of ``halfband``,          |
|                                    |                | ``cfr_gen`` and ``cfr_cordic`` come from |
|                                    |                | a copy whose shared header lacked the    |
|                                    |                | size macro of the lag correlator, which  |
|                                    |                | none of them uses; the sources of every  |
|                                    |                | laid-out unit are otherwise those of     |
|                                    |                | this release                             |
+------------------------------------+----------------+------------------------------------------+
| Crest-reduction stage above 40,000 | Missed target  | No size macro gets the stage below       |
| cells                              |                | 40,000 cells: at 1 of its 8 generators   |
|                                    |                | it still holds 41,124, because its       |
|                                    |                | CORDIC, one generator and its sample     |
|                                    |                | delay do not shrink. Its generator,      |
|                                    |                | CORDIC and pulse pool (``hld_cfr_pool``) |
|                                    |                | are laid out at full size, and the rest  |
|                                    |                | of the stage (sample delay, detection,   |
|                                    |                | clip and rounding) in the stage at 1     |
|                                    |                | generator, the only unit above 40,000    |
|                                    |                | cells                                    |
+------------------------------------+----------------+------------------------------------------+
| Logic of split units not laid out  | Not run        | The accumulator, the solver and the      |
|                                    |                | alignment are laid out as their modules  |
|                                    |                | (section 4.2 of the synthesis results).  |
|                                    |                | Their own top-level logic is not laid    |
|                                    |                | out: the accumulator's 2,658 cells, the  |
|                                    |                | solver's working RAM macro and the       |
|                                    |                | alignment's 1,325 cells and divider. The |
|                                    |                | input and output slices are not laid out |
|                                    |                | either, and the whole design is not laid |
|                                    |                | out in one piece                         |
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
|                                    |                | on this release. On eight cores shared   |
|                                    |                | with two layout runs and the synthesis,  |
|                                    |                | ``.ci/run`` passed in 1,985 s with 7,152 |
|                                    |                | s of processor time (coverage 1,982 s,   |
|                                    |                | mutants 1,601 s, formal 642 s, lint with |
|                                    |                | elaboration 207 s). Divided over two     |
|                                    |                | cores that processor time alone is about |
|                                    |                | 60 minutes, an estimate and not a        |
|                                    |                | measurement                              |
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
| Alignment end clock sized by       | Weakness       | The alignment ends 13,620 clocks after   |
| analysis                           |                | its start for every capture. The padding |
|                                    |                | was sized by working through the slowest |
|                                    |                | path (a latched gain after 26 scaling    |
|                                    |                | shifts, a late error write-back and a    |
|                                    |                | logarithm of 47 shifts). No test reaches |
|                                    |                | that path (the unit bench reaches 24     |
|                                    |                | shifts), and the checker                 |
|                                    |                | ``hld_eng_timing_chk`` asserts the end   |
|                                    |                | clock in every run, so a longer path     |
|                                    |                | would fail a test rather than pass       |
|                                    |                | unseen                                   |
+------------------------------------+----------------+------------------------------------------+
| Accumulation clocks taken from the | Weakness       | The accumulation clocks ``C(N)`` of      |
| design                             |                | section 6.3 of the specification were    |
|                                    |                | measured on the RTL for every ``N`` and  |
|                                    |                | written into the specification, which    |
|                                    |                | the model follows. They were not derived |
|                                    |                | by an independent count of the           |
|                                    |                | accumulator's passes                     |
+------------------------------------+----------------+------------------------------------------+
| Engine reset phases of the solve   | Weakness       | ``eng_reset_engine`` places its resets   |
| slot                               |                | in settling, capture, alignment and      |
|                                    |                | accumulation and in the first clock      |
|                                    |                | after each ends, by the clocks of        |
|                                    |                | section 6.3. The specification gives no  |
|                                    |                | clocks for the solve, the conversion and |
|                                    |                | the load, so the resets of the solve     |
|                                    |                | slot are placed by the diagnostic busy   |
|                                    |                | bit of ``ENG_STATUS``, and none is       |
|                                    |                | placed in the conversion or after the    |
|                                    |                | end of the load                          |
+------------------------------------+----------------+------------------------------------------+
| Short slots                        | Weakness       | The specification states no smallest     |
|                                    |                | ``ENG_SLOT_LEN``. In a slot shorter than |
|                                    |                | 8 clocks a job cut in capture ends in    |
|                                    |                | the last clock of the slot rather than   |
|                                    |                | in clock 7, which the specification does |
|                                    |                | not state. Such slots cannot hold a      |
|                                    |                | capture, and no test uses them.          |
|                                    |                | ``work_slot`` of the engine tests does   |
|                                    |                | not cover the work of 5 or 7 basis       |
|                                    |                | functions, which no test uses            |
+------------------------------------+----------------+------------------------------------------+
| Candidate kept through an          | Weakness       | ``eng_overrun_keeps_good`` checks, with  |
| accumulation overrun               |                | one basis function and one seed, that a  |
|                                    |                | candidate accepted at the alignment end  |
|                                    |                | stays the last good set when the         |
|                                    |                | accumulation of the same job overruns    |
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
