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
| Fixed-point NMSE within 1 dB of    | Missed target  | Measured after six refreshes with the    |
| double precision                   |                | recommended configuration.               |
|                                    |                | ``eng_linearization`` (mild point):      |
|                                    |                | fixed point -52.6, -50.6, -49.0 and      |
|                                    |                | -47.8 dB against double precision -57.9, |
|                                    |                | -56.9, -55.8 and -55.0 dB on paths 0 to  |
|                                    |                | 3. ``eng_linearization_hard``: -49.9,    |
|                                    |                | -47.2, -46.4 and -45.9 dB against -52.0, |
|                                    |                | -48.9, -48.8 and -49.2 dB. The model's   |
|                                    |                | own closed loop comes closer             |
|                                    |                | (``recommended_mild``: -65.2 against     |
|                                    |                | -66.3 dB on path 0, every other path and |
|                                    |                | the hard point within 0.5 dB;            |
|                                    |                | ``closed_loop_nmse``: -60.3 against      |
|                                    |                | -64.6 dB in-loop). The linearization     |
|                                    |                | study of the verification plan traces    |
|                                    |                | most of the gap to the 8-tap fractional- |
|                                    |                | delay filter, which cannot follow the    |
|                                    |                | half-band images near half the DAC rate. |
|                                    |                | A 16-tap filter recovered 0.8 dB only,   |
|                                    |                | so no change is decided. Two attempts    |
|                                    |                | were made                                |
+------------------------------------+----------------+------------------------------------------+
| ``eng_linearization``,             | Failing test   | Each fails only on the NMSE target of    |
| ``eng_linearization_hard``,        |                | the row above. The RTL matches the       |
| ``eng_linearization_32``           |                | fixed-point model bit for bit, and the   |
|                                    |                | ACLR improvement target is met on every  |
|                                    |                | path at both points (19.3, 18.2, 17.7,   |
|                                    |                | 18.3 dB mild, 27.0, 24.7, 26.1, 28.3 dB  |
|                                    |                | hard and 26.6, 28.2, 27.5, 24.3 dB with  |
|                                    |                | 32 entries)                              |
+------------------------------------+----------------+------------------------------------------+
| ``closed_loop_nmse``,              | Failing test   | Model self-tests of the same NMSE        |
| ``recommended_mild``               |                | target, figures in the first row         |
+------------------------------------+----------------+------------------------------------------+
| NMSE gap between model and         | Weakness       | The model's closed loop misses the NMSE  |
| testbench                          |                | limit by 0.1 dB on one path              |
|                                    |                | (``recommended_mild``), while the top-   |
|                                    |                | level tests miss it by 1.7 to 7.2 dB on  |
|                                    |                | the same configuration with ACLR figures |
|                                    |                | of the two loops within about 1 dB. With |
|                                    |                | 32 entries the fixed-point loop reaches  |
|                                    |                | a better ACLR than double precision      |
|                                    |                | (-73.7 against -69.5 dB on path 0) and   |
|                                    |                | still a worse NMSE (-53.1 against -59.7  |
|                                    |                | dB), which points at a linear gain or    |
|                                    |                | delay term that the testbench's NMSE     |
|                                    |                | measure does not remove. This has not    |
|                                    |                | been investigated                        |
+------------------------------------+----------------+------------------------------------------+
| Linearization test run time        | Weakness       | Each linearization test needs about 30   |
|                                    |                | slots of 131,000 clocks and runs for 8   |
|                                    |                | to 15 minutes, so                        |
|                                    |                | ``eng_linearization_32`` can reach the   |
|                                    |                | run limit of the coverage build          |
+------------------------------------+----------------+------------------------------------------+
| Whole-design synthesis             | Not finished   | A ``make synth`` of ``hld_dfe_top`` was  |
|                                    |                | started from the transmit paths,         |
|                                    |                | register file and top of this release,   |
|                                    |                | with the adaptation engine of the        |
|                                    |                | previous one. After about 3 hours it was |
|                                    |                | still in the ABC mapping, module by      |
|                                    |                | module with the four paths uniquified    |
|                                    |                | (62 modules done, most of them pulse     |
|                                    |                | generators), and did not finish. The     |
|                                    |                | unit figures of ``doc/synthesis.rst``    |
|                                    |                | (``hld_tx_path`` 504,666 cells with 1.1  |
|                                    |                | ps of setup slack, no failing path)      |
|                                    |                | stand for the transmit path, whose RTL   |
|                                    |                | is unchanged apart from named widths.    |
|                                    |                | The engine of this release has not been  |
|                                    |                | synthesized, and no layout was run       |
+------------------------------------+----------------+------------------------------------------+
| CI run time                        | Weakness       | ``.ci/run`` runs the coverage build of   |
|                                    |                | the whole suite, the proofs and the      |
|                                    |                | mutants. On the 8-core machine, shared   |
|                                    |                | with a synthesis run, the coverage suite |
|                                    |                | took 30 minutes and the whole of         |
|                                    |                | ``.ci/run`` 39, with the stages one      |
|                                    |                | after the other, against an aim of half  |
|                                    |                | an hour. The stages now run side by      |
|                                    |                | side, and the longest top-level runs     |
|                                    |                | start first. ``make coverage`` with      |
|                                    |                | ``JOBS=8`` then took 1,198 s (20         |
|                                    |                | minutes) on the same machine, shared     |
|                                    |                | with a synthesis for part of the time,   |
|                                    |                | and used 130 processor-minutes, of which |
|                                    |                | ``eng_linearization_32`` ran for 930 s.  |
|                                    |                | The whole of ``.ci/run`` has not been    |
|                                    |                | timed since                              |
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
|                                    |                | The row is left out of CI, and the other |
|                                    |                | crest stage rows run there               |
+------------------------------------+----------------+------------------------------------------+
| Formal abstractions                | Weakness       | The crest reduction proof uses 5-bit     |
|                                    |                | samples and held thresholds. The         |
|                                    |                | scheduler proof cuts the release units   |
|                                    |                | and the coefficient store, uses 8- and   |
|                                    |                | 12-clock slots, is bounded at 24 clocks  |
|                                    |                | and does not model software swaps        |
+------------------------------------+----------------+------------------------------------------+
| Release drop and swap arming rules | Weakness       | ``hld_sched_chk`` has no concurrent      |
| of section 6.1 in the checker      |                | assertion for the drop of a release      |
|                                    |                | whose previous job has not completed, or |
|                                    |                | for swap arming on the job's own path.   |
|                                    |                | Only the formal proof checks them        |
+------------------------------------+----------------+------------------------------------------+
| Scheduler unit test and quarantine | Weakness       | The scheduler bench keeps its reference  |
| clears                             |                | at slot level, so it writes              |
|                                    |                | ``QUARANTINE_CLEAR`` only for a path     |
|                                    |                | with no job. A clear in the clock of a   |
|                                    |                | fault of the same path is checked by no  |
|                                    |                | test                                     |
+------------------------------------+----------------+------------------------------------------+
| Mode change seen in clock 0        | Weakness       | The engine model still lets a ``MODE``   |
|                                    |                | change see the swap state of clock 1 of  |
|                                    |                | the slot, while section 6.8 gives clock  |
|                                    |                | 0. No test places a swap beat in clock 0 |
|                                    |                | of a slot with a mode change pending     |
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
| Area of the pulse generators       | Weakness       | One transmit path is 504,666 cells, 37 % |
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
