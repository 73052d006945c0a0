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
| ``eng_linearization``,             | Failing test   | The RTL does not yet centre the          |
| ``eng_linearization_hard``,        |                | regularization on the applied vector and |
| ``eng_linearization_32``           |                | fill the tables from the fill bin        |
|                                    |                | (interface specification, sections 6.4   |
|                                    |                | and 6.5), so it leaves the model at the  |
|                                    |                | first solve. The model meets the ACLR    |
|                                    |                | target on every path, see the next row   |
+------------------------------------+----------------+------------------------------------------+
| Fixed-point NMSE within 1 dB of    | Missed target  | Output NMSE after six refreshes          |
| double precision                   |                | (``recommended_mild`` in                 |
|                                    |                | ``engine_selftest``): -64.7 dB against   |
|                                    |                | -66.0 dB on path 0 at the mild point.    |
|                                    |                | The other three paths and every path at  |
|                                    |                | the hard point are within 0.5 dB, and    |
|                                    |                | the ACLR improvement is 21.8 to 28.5 dB  |
|                                    |                | on every path at both points. In-loop    |
|                                    |                | NMSE (``closed_loop_nmse``): -60.3 dB    |
|                                    |                | against -64.9 dB. The 8-tap fractional-  |
|                                    |                | delay filter cannot follow the half-band |
|                                    |                | images near half the DAC rate, which     |
|                                    |                | costs about 3.5 dB in-loop and up to 1.2 |
|                                    |                | dB of output NMSE (linearization study   |
|                                    |                | of the verification plan). A 16-tap      |
|                                    |                | filter recovered 0.8 dB only, and no fix |
|                                    |                | is decided yet                           |
+------------------------------------+----------------+------------------------------------------+
| ``eng_monitor_fault``              | Failing test   | After a fault of a MONITOR job on a path |
|                                    |                | whose last ADAPT candidate is still      |
|                                    |                | applied, the design arms a swap back to  |
|                                    |                | the last good bank. Sections 6.6 and 6.8 |
|                                    |                | judge sets only in ADAPT and give the    |
|                                    |                | inactive bank to software in MONITOR     |
+------------------------------------+----------------+------------------------------------------+
| ACLR improvement of the model's    | Failing test   | ``closed_loop_aclr`` in                  |
| closed loop                        |                | ``engine_selftest`` measures 15.0 dB     |
|                                    |                | (just under the 15 dB target) since the  |
|                                    |                | model captures in the exact clocks of    |
|                                    |                | section 6.2, 6 clocks later in the slot  |
|                                    |                | than before                              |
+------------------------------------+----------------+------------------------------------------+
| Engine reset phases and            | Weakness       | ``eng_reset_engine`` places its          |
| ``ENG_DELAY``                      |                | alignment and accumulation resets by the |
|                                    |                | approximate work figures of section 5.6, |
|                                    |                | as no register shows those phases. The   |
|                                    |                | engine model has no held loop delay yet, |
|                                    |                | so ``ENG_DELAY`` after a reset is not    |
|                                    |                | checked                                  |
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
| Mutants m09 and m25 waived         | Weakness       | Neither can be killed by a test. m09     |
|                                    |                | changes a reset value that only empty    |
|                                    |                | beats read, m25 adds a second driver     |
|                                    |                | that Verilator orders before the         |
|                                    |                | original one. Neither is proved: m09     |
|                                    |                | needs an invariant across the whole      |
|                                    |                | actuator pipeline, and eqy cannot        |
|                                    |                | partition m25                            |
+------------------------------------+----------------+------------------------------------------+
| Mutant m28 without a result        | Weakness       | The fault turns a loop of the pulse      |
|                                    |                | generator into one of about 2^31         |
|                                    |                | iterations, so every run of it ends on   |
|                                    |                | the wall-clock limit, which is no kill.  |
|                                    |                | The crest stage's mutants stay out of CI |
+------------------------------------+----------------+------------------------------------------+
| Mutant run time                    | Weakness       | The mutants of continuous integration    |
|                                    |                | took 9 minutes on 2 jobs of the shared   |
|                                    |                | machine, where the aim is about 8. The   |
|                                    |                | last full run on 4 jobs, with the model  |
|                                    |                | still optimised, took 38 minutes         |
+------------------------------------+----------------+------------------------------------------+
| Mutant equivalence proofs not      | Weakness       | The proofs of m11, m14, m15 and m38 read |
| rerun                              |                | the crest stage and the alignment unit   |
|                                    |                | as they are now. ``make mutants`` does   |
|                                    |                | not rerun them, so they must be rerun    |
|                                    |                | by hand when those units change          |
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
| Counter saturation                 | Weakness       | 0xFFFFFFFF is not reached in simulation. |
|                                    |                | The counter module is proved by the      |
|                                    |                | formal proof in ``dv/formal/counter``,   |
|                                    |                | which no make target runs yet            |
+------------------------------------+----------------+------------------------------------------+
