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
| Coverage and formal targets        | Unbuilt        | The coverage and formal make targets     |
|                                    | feature        | are not written yet                      |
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
