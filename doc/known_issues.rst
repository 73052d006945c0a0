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
| ACLR improvement of at least 15 dB | Missed target  | ``eng_linearization`` measures 21.7,     |
| on every path                      |                | 9.7, 11.6 and 12.6 dB on paths 0 to 3.   |
|                                    |                | Converged candidates are rolled back     |
|                                    |                | when the 1/32-sample delay estimate      |
|                                    |                | flips by one step between captures       |
+------------------------------------+----------------+------------------------------------------+
| Fixed-point NMSE within 1 dB of    | Missed target  | ``eng_linearization`` measures -53.4 dB  |
| double precision                   |                | against -62.1 dB on path 0 (best path),  |
|                                    |                | and the model's own closed loop          |
|                                    |                | (``closed_loop_nmse`` in                 |
|                                    |                | ``engine_selftest``) -47.4 dB against    |
|                                    |                | -50.8 dB, for the same cause             |
+------------------------------------+----------------+------------------------------------------+
| ``eng_miss_overrun``,              | Failing test   | With a period of one slot the design     |
| ``eng_random`` (seed 2)            |                | drops and counts fewer jobs than the     |
|                                    |                | model for a path whose previous job is   |
|                                    |                | still completing. Not yet decided which  |
|                                    |                | side breaks section 6.1                  |
+------------------------------------+----------------+------------------------------------------+
| ``eng_late_swap``                  | Failing test   | A path whose swap waits past its         |
|                                    |                | deadline moves the capture instants of   |
|                                    |                | another path, which the isolation        |
|                                    |                | requirement forbids                      |
+------------------------------------+----------------+------------------------------------------+
| ``eng_reset_engine``               | Failing test   | Design and model disagree on the         |
|                                    |                | observation select and the job state     |
|                                    |                | after an engine reset                    |
+------------------------------------+----------------+------------------------------------------+
| ``eng_swap_capture``               | Failing test,  | The model learns the design's capture    |
|                                    | testbench      | start from ``CAPTURE_INDEX`` only after  |
|                                    | weakness       | the held swap has been handed over, so   |
|                                    |                | its swap beat is early by the difference |
|                                    |                | between its own and the design's start   |
+------------------------------------+----------------+------------------------------------------+
| Whole-design synthesis and layout  | Not run        | ``make synth`` was run per unit (one     |
|                                    |                | transmit path, the register file, the    |
|                                    |                | engine). The whole design would take     |
|                                    |                | over two hours. No layout was run        |
+------------------------------------+----------------+------------------------------------------+
| Coverage target                    | Unbuilt        | The coverage make target is not written  |
|                                    | feature        | yet                                      |
+------------------------------------+----------------+------------------------------------------+
| Formal ``sched dispatch``          | Failing proof  | The scheduler dispatches the earliest    |
|                                    |                | pending job even in a slot in which      |
|                                    |                | another path released. Slot 0: paths 0   |
|                                    |                | and 1 release with deadlines 129 and     |
|                                    |                | 255, path 0 is dispatched. Slot 1: path  |
|                                    |                | 3 releases with deadline 255. Path 3     |
|                                    |                | must be dispatched, path 1 is            |
+------------------------------------+----------------+------------------------------------------+
| Formal ``sched dropped``           | Failing proof, | When every job released at a boundary is |
|                                    | open question  | dropped in step 3, the scheduler         |
|                                    |                | dispatches a pending job. Section 6.1 of |
|                                    |                | the interface specification does not say |
|                                    |                | whether such a slot counts               |
|                                    |                | as one with a release. The proof takes   |
|                                    |                | it as one, so no job is dispatched       |
+------------------------------------+----------------+------------------------------------------+
| Formal ``sched account``           | Failing proof  | A swap armed in step 1 that takes effect |
|                                    |                | in the release clock (boundary beat in   |
|                                    |                | the second clock of the slot) completes  |
|                                    |                | its job before the release, which is     |
|                                    |                | then pending. Section 6.1 of the         |
|                                    |                | interface specification drops it with    |
|                                    |                | one miss. A swap armed earlier that      |
|                                    |                | takes effect between step 1 and step 2   |
|                                    |                | is treated the same way                  |
+------------------------------------+----------------+------------------------------------------+
| Formal ``sched modeoff``           | Failing proof, | A pending job of a path whose ``MODE``   |
|                                    | open question  | changes to OFF disappears with no miss   |
|                                    |                | and no completion. Section 6.8 of the    |
|                                    |                | interface specification does not say how |
|                                    |                | it is counted                            |
+------------------------------------+----------------+------------------------------------------+
| Release drop and swap arming rules | Weakness       | ``hld_sched_chk`` has no concurrent      |
| of section 6.1 in the checker      |                | assertion for the drop of a release      |
|                                    |                | whose previous job has not completed, or |
|                                    |                | for swap arming on the job's own path.   |
|                                    |                | Only the formal proof checks them        |
+------------------------------------+----------------+------------------------------------------+
| Formal abstractions                | Weakness       | The crest reduction proof uses 5-bit     |
|                                    |                | samples and held thresholds, the         |
|                                    |                | scheduler proof cuts the release units   |
|                                    |                | and the coefficient store, uses 8- and   |
|                                    |                | 12-clock slots, is bounded at 24 clocks  |
|                                    |                | and does not model software swaps        |
+------------------------------------+----------------+------------------------------------------+
| Surviving mutants m09, m11, m14,   | Weakness       | Reset values of datapath registers and   |
| m15, m25                           |                | redundant sign bits in the crest         |
|                                    |                | reduction stage and the actuator. They   |
|                                    |                | have neither a killing test nor a proof, |
|                                    |                | so the cfr and dpd mutants are not in CI |
+------------------------------------+----------------+------------------------------------------+
| Mutants of the register file and   | Weakness       | Their tests run the whole top-level      |
| the common units not in CI         |                | testbench, which is too slow to run once |
|                                    |                | per mutant in CI. m27 has not been run   |
|                                    |                | since its first run failed to build      |
+------------------------------------+----------------+------------------------------------------+
| Area of the pulse generators and   | Weakness       | One transmit path is 504,666 cells, 37 % |
| of the engine multipliers          |                | of it in the 16 pulse generators, and    |
|                                    |                | the engine is 757,624 cells              |
+------------------------------------+----------------+------------------------------------------+
| PAPR at the 0.01 % point           | Weakness       | The measured point rests on about 20     |
|                                    |                | samples of each 60,000-sample run, about |
|                                    |                | 0.1 dB of statistical spread, one seed   |
+------------------------------------+----------------+------------------------------------------+
| EVM method                         | Weakness       | EVM is the in-band error against the     |
|                                    |                | input, filtered to each carrier. The     |
|                                    |                | carriers are not demodulated             |
+------------------------------------+----------------+------------------------------------------+
| Counter saturation at the top      | Weakness       | 0xFFFFFFFF is reached only in the        |
| level                              |                | register file unit test, which forces    |
|                                    |                | the counter through the simulator's      |
|                                    |                | internal names                           |
+------------------------------------+----------------+------------------------------------------+
| Deliberate checker errors in the   | Weakness       | The actuator unit test drives 42 refused |
| actuator unit test log             |                | writes on purpose and expects the bound  |
|                                    |                | checker to report each one, so a passing |
|                                    |                | log contains 42 assertion messages       |
+------------------------------------+----------------+------------------------------------------+
