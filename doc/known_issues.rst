.. ===========================================================================
.. known_issues.rst : Headland-DFE known issues
.. ===========================================================================

============
Known issues
============

1. List
=======

Every failing test, missed target, unbuilt feature and known weakness of the
current release is listed in the table below with its reason.

+------------------------------------+----------------+------------------------------------------+
| Item                               | Kind           | Reason                                   |
+====================================+================+==========================================+
| Adaptation engine (capture,        | Unbuilt        | Specified in the interface specification,|
| alignment, correlation             | feature        | section 6, but not implemented. Its      |
| accumulator, solver, scheduler,    |                | registers and windows answer SLVERR,     |
| health monitor)                    |                | ``obs_path_sel`` stays 0 and observed    |
|                                    |                | beats are discarded                      |
+------------------------------------+----------------+------------------------------------------+
| Linearization, sharing and refresh | Unmeasured     | They need the adaptation engine          |
| targets                            | targets        |                                          |
+------------------------------------+----------------+------------------------------------------+
| Synthesis, timing and layout       | Not run        | ``make synth`` and the layout flow have  |
|                                    |                | not been run on the full design, so the  |
|                                    |                | 368.64 MHz clock is not yet confirmed    |
+------------------------------------+----------------+------------------------------------------+
| Coverage and formal targets        | Unbuilt        | They join CI once every unit runs at the |
|                                    | feature        | top level, which needs the engine        |
+------------------------------------+----------------+------------------------------------------+
| Pulse generator table select       | Weakness       | Each of the 64 generators selects one of |
|                                    |                | 96 table entries of 36 bits every clock. |
|                                    |                | The area cost has not been measured      |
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
