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
| Layout and gate-level checks       | Not run        | ``make synth`` synthesizes and times the |
|                                    |                | whole design before placement (no        |
|                                    |                | failing setup path, 872.1 ps of slack at |
|                                    |                | the WC corner). Floorplan, placement,    |
|                                    |                | clock tree, routing, the BC corner, hold |
|                                    |                | repair and simulation of the netlist     |
|                                    |                | have not been run, so there is no        |
|                                    |                | ``make pnr``. The shared modules come    |
|                                    |                | from an option of the slang front end    |
|                                    |                | that its authors call experimental, and  |
|                                    |                | the netlist is neither simulated nor     |
|                                    |                | checked for equivalence                  |
+------------------------------------+----------------+------------------------------------------+
| CI run time                        | Weakness       | ``.ci/run`` took 26 minutes 43 seconds   |
|                                    |                | on the 8-core machine from a clean clone |
|                                    |                | with an empty HOME, with its four stages |
|                                    |                | side by side and a synthesis run on the  |
|                                    |                | same machine. The coverage stage took    |
|                                    |                | 1,598 s. This meets the half-hour aim    |
|                                    |                | only on eight cores. On four cores the   |
|                                    |                | stages are bound by processor time and   |
|                                    |                | are expected to take 40 to 45 minutes,   |
|                                    |                | which has not been measured              |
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
|                                    |                | and models held software requests but no |
|                                    |                | armed software swap                      |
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
| Hand-over in clock 1 of a mode     | Weakness       | Section 6.8 lets a held request count    |
| change                             |                | until it is handed over, and a handed    |
|                                    |                | over request acts as a SWAP_REQ of its   |
|                                    |                | clock, which clock 1 judges by the new   |
|                                    |                | mode. The model counts the request as    |
|                                    |                | held through its hand-over clock, so a   |
|                                    |                | hand-over in clock 1 holds the change    |
|                                    |                | back, as ``eng_mode_held_edge`` expects. |
|                                    |                | The specification does not state this    |
|                                    |                | clock                                    |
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
