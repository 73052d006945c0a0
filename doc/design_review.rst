.. ===========================================================================
.. design_review.rst : Headland-DFE design review record
.. ===========================================================================

=============================
Headland-DFE Design Review
=============================

1. Review of the plan
=====================

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. Each finding is a concrete failing case. The
table below gives each case, its severity, the fix now in the
specification and the test or run that covers it. Test names refer to the
top-level testbench (``hld_tb --test NAME``) unless a unit testbench is
named.

+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| ID    | Failing case                      | Severity     | Fix                                | Covered by                |
+=======+===================================+==============+====================================+===========================+
| DR-1  | A 3 to 5 dB load rise makes the   | Loop hang    | Only a candidate can diverge. A    | ``eng_load_step``         |
|       | last good set measure worse than  |              | capture taken with the last good   |                           |
|       | its own old NMSE, so it is rolled |              | set refreshes the reference and    |                           |
|       | back to itself until quarantine   |              | always solves a new candidate      |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-2  | Captures stay below bin 42, the   | Loop hang    | The highest reached bin is         | ``eng_low_bins``          |
|       | polynomial extrapolated above it  |              | recorded, higher bins copy its     |                           |
|       | leaves the LUT range, and every   |              | entry, and only reached bins are   |                           |
|       | conversion faults                 |              | range-checked                      |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-3  | A carrier retune of about 18      | EVM, ACLR,   | Shadow carrier registers, a commit | ``cfr_retune``            |
|       | writes rebuilt the pulse on every | model        | write and a switch a fixed 512     |                           |
|       | write, so pulses mixed old and    | mismatch     | samples after it, reported as a    |                           |
|       | new settings                      |              | sample index. A second commit      |                           |
|       |                                   |              | while pending is refused           |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-4  | The path advanced only on         | Latency      | The path advances whenever the     | ``latency``, ``flow``     |
|       | accepted input, so a 10,000-clock |              | output slice has room and inserts  |                           |
|       | gap delayed the end of a burst by |              | an empty sample on an input gap    |                           |
|       | 10,116 clocks                     |              |                                    |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-5  | A mode change in the middle of a  | Data         | Mode writes take effect at a slot  | ``eng_mode_during_load``  |
|       | solver load let a half-new set go | corruption   | boundary with no job or armed swap |                           |
|       | on air                            |              | of the path. The store is          |                           |
|       |                                   |              | engine-owned in ADAPT              |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-6  | A path reset cleared an armed     | Data         | A path reset keeps the bank        | ``reset_swap_armed``,     |
|       | swap, so the engine's view of the | corruption   | select, the valid flags and an     | ``eng_reset_swap_armed``  |
|       | banks and the store disagreed     |              | armed swap, and only restarts the  |                           |
|       |                                   |              | boundary counter                   |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-7  | A boundary period of 131,072      | Refresh      | A job completes when its swap      | ``swap``,                 |
|       | samples stretched refresh         | target, miss | takes effect and a late completion | ``eng_boundary_period``   |
|       | intervals to 2.13 ms without a    | undetected   | is a miss. The boundary period in  |                           |
|       | counted miss                      |              | ADAPT is limited to 17,280 beats   |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-8  | A 32-tap pulse is wider than a 20 | EVM, ACLR    | A 48-tap pulse with a 15-clock     | ``papr_evm_narrow``,      |
|       | MHz carrier, so one carrier's     |              | detection. The narrowest supported | ``papr_evm_wide``         |
|       | noise landed in its neighbour     |              | carrier is 40 MHz                  |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+

2. Second review of the plan
============================

A second reading of the plan and the requirements found the cases below.
Each held for the plan and changed the specification.

+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| ID    | Failing case                      | Severity     | Fix                                | Covered by                |
+=======+===================================+==============+====================================+===========================+
| DR-9  | A full least-squares gain refit   | PA overdrive | The loop gain takes its phase from |                           |
|       | on every capture hides a slow     |              | the fit and its magnitude from a   | ``eng_gain_creep``        |
|       | rise of the predistorter gain of  |              | per-path reference (``GAIN_REF``)  |                           |
|       | about mu times the NMSE per       |              |                                    |                           |
|       | refresh                           |              |                                    |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-10 | A candidate that saturates the    | Bad set on   | A capture or alignment fault with  |                           |
|       | feedback is never judged, so it   | air          | an unjudged candidate applied arms | ``eng_bad_candidate``     |
|       | stays on air through quarantine   |              | the swap back to the last good     |                           |
|       |                                   |              | bank. Quarantine leaves the last   |                           |
|       |                                   |              | good set applied                   |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-11 | After low-traffic refreshes the   | Loop hang    | The solver fits the new set to the |                           |
|       | stored polynomial disagrees with  |              | output of the set as loaded        | ``eng_low_then_full``     |
|       | the filled LUT and every later    |              | (filled bins included) minus mu    |                           |
|       | conversion faults                 |              | times the error                    |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-12 | Software could write a bank whose | Data         | Inactive-bank writes are refused   | ``swap_write_block``,     |
|       | swap was already armed, so a      | corruption   | from the arming of a swap until 16 | ``eng_write_block``       |
|       | mixed set went on air             |              | advances after it took effect. A   |                           |
|       |                                   |              | mode change also waits for an      |                           |
|       |                                   |              | armed swap                         |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-13 | A boundary period allowed as a    | Refresh      | The divisor option is removed. A   |                           |
|       | divisor of the refresh period     | target,      | job released while the previous    | ``eng_late_swap``         |
|       | delayed a swap past its deadline  | isolation    | one of its path is unfinished is   |                           |
|       | and moved another path's capture  |              | dropped as a miss and its slot     |                           |
|       |                                   |              | stays idle                         |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-14 | A healthy path with no traffic is | Healthy path | Each segment's transmit power is   |                           |
|       | quarantined for feedback loss     | locked out   | checked too. Below                 | ``eng_no_signal``         |
|       |                                   |              | ``ENG_TX_POWER_MIN`` the job ends  |                           |
|       |                                   |              | with a no-signal outcome that is   |                           |
|       |                                   |              | not a fault                        |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-15 | A software swap request reached   | Data         | The mode change also waits for a   | ``eng_mode_write_edge``,  |
|       | the path in clock 0 of the slot   | corruption   | swap armed in clock 0 or 1 and for | ``eng_mode_held_edge``,   |
|       | of a change to ADAPT, or was held |              | a request held by a capture        | checker                   |
|       | by a MONITOR capture and handed   |              | through its hand-over clock        | ``hld_sched_chk``         |
|       | over after it, so a set armed by  |              | (section 6.8)                      |                           |
|       | software went on air in ADAPT     |              |                                    |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-16 | A ``SWAP_REQ``, inactive bank or  | Data         | Writes performed in clock 1 of a   | ``eng_mode_write_edge``,  |
|       | coefficient store write in clock  | corruption   | mode change are judged by the new  | ``unit/sched``, checker   |
|       | 1 of a change to ADAPT was judged |              | mode (sections 6.8 and 7)          | ``hld_regs_chk``          |
|       | by the old mode and accepted      |              |                                    |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| DR-17 | Software read the last good       | Wrong vector | Each word is of the old or the new | ``eng_window_read``       |
|       | window while the health monitor   | read back    | vector, and two passes that agree  |                           |
|       | updated it and got words of two   |              | give a whole vector (section 5.7)  |                           |
|       | vectors                           |              |                                    |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+

3. Engine invariants and corner cases
=====================================

The requirements state the invariants and corner cases of the engine in
the table below. Each has a rule in the specification and a covering test.
The healthy-path check of the testbench (a healthy path counts no miss and
swaps at least every 2 ms while in ADAPT) runs in every test.

+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| ID    | Case                              | Severity     | Rule                               | Covered by                |
+=======+===================================+==============+====================================+===========================+
| EC-1  | A path's output is bit-identical  | Isolation    | At most one release per slot, a    | ``eng_isolation``,        |
|       | whatever the other paths are      |              | pending job only in a slot without | ``eng_late_swap``,        |
|       | doing                             |              | another release, dropped releases  | ``eng_random``            |
|       |                                   |              | counted (section 6.1)              |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-2  | No healthy path misses its        | Refresh      | Release rule and the table of      | Every test (healthy-path  |
|       | refresh deadline                  | target       | event orders (section 6.1)         | check), ``eng_refresh``   |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-3  | A faulted path delays the others  | Isolation    | A fault ends only its own job, the | ``eng_isolation``,        |
|       | by at most one capture slot and   |              | slot stays idle for a dropped      | ``eng_random``            |
|       | never changes a bit of their      |              | release (sections 6.1 and 6.6)     |                           |
|       | outputs                           |              |                                    |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-4  | With four healthy paths each path | Refresh      | Period of 4 slots and a boundary   | ``eng_refresh``, every    |
|       | is refreshed at least every 2 ms  | target       | period of at most 17,280 beats     | test (healthy-path check) |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-5  | A path whose previous job is      | Miss count   | Table of event orders at a release | ``eng_miss_overrun``,     |
|       | still completing is released      |              | (section 6.1)                      | ``eng_random``            |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-6  | Feedback vanishes or saturates in | Bad set on   | Segment checks end the job, a      | ``eng_feedback_faults``,  |
|       | mid-capture                       | air          | candidate is swapped back in ADAPT | ``eng_random``,           |
|       |                                   |              | only (sections 6.2, 6.6 and 6.8)   | ``eng_monitor_fault``     |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-7  | A carrier is disabled while its   | EVM, model   | Pulses in flight are kept, peaks   | ``cfr_disable``,          |
|       | pulses are in flight              | mismatch     | from the switch use the new bank   | ``eng_random``            |
|       |                                   |              | (section 7)                        |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-8  | A swap request coincides with a   | Capture      | Capture start, hold and hand-over  | ``eng_swap_capture``      |
|       | capture start on the same path    | corrupted    | clocks (section 6.2)               |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-9  | An engine reset falls in any      | Data         | Engine reset table (section 3.1)   | ``eng_reset_engine``,     |
|       | phase of a job                    | corruption   |                                    | ``eng_random``            |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+
| EC-10 | A path still holding an older     | Isolation    | A dropped release counts as a      | ``make formal`` (``sched  |
|       | pending job releases again in a   |              | release, but only a job kept       | dispatch``), checker      |
|       | slot where another path releases, |              | pending at this boundary competes  | ``hld_sched_chk``         |
|       | and its older job took that slot  |              | (section 6.1)                      |                           |
+-------+-----------------------------------+--------------+------------------------------------+---------------------------+

Every covering test of the engine cases passes in the current release.
The tests that fail for other reasons are listed in the known issues.
