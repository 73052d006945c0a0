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
| Coverage and formal targets        | Unbuilt        | The coverage and formal make targets     |
|                                    | feature        | are not written yet                      |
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
