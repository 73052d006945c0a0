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
Each held for the plan and changed the specification. Rows DR-18 to
DR-26 come from a later reading of every register, bank and store that
software and the engine both reach, and of the job timing. Rows DR-30 to
DR-40 are defects found at the top level with legal input, each fixed in
the design or its checkers.

+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| ID    | Failing case                    | Severity     | Fix                             | Covered by                     |
+=======+=================================+==============+=================================+================================+
| DR-9  | A full least-squares gain refit | PA overdrive | The loop gain takes its phase   | ``eng_gain_creep``             |
|       | on every capture hides a slow   |              | from the fit and its magnitude  |                                |
|       | rise of the predistorter gain   |              | from a per-path reference       |                                |
|       | of about mu times the NMSE per  |              | (``GAIN_REF``)                  |                                |
|       | refresh                         |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-10 | A candidate that saturates the  | Bad set on   | A capture or alignment fault    | ``eng_bad_candidate``          |
|       | feedback is never judged, so it | air          | with an unjudged candidate      |                                |
|       | stays on air through quarantine |              | applied arms the swap back to   |                                |
|       |                                 |              | the last good bank. Quarantine  |                                |
|       |                                 |              | leaves the last good set        |                                |
|       |                                 |              | applied                         |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-11 | After low-traffic refreshes the | Loop hang    | The solver fits the new set to  | ``eng_low_then_full``          |
|       | stored polynomial disagrees     |              | the output of the set as loaded |                                |
|       | with the filled LUT and every   |              | (filled bins included) minus mu |                                |
|       | later conversion faults         |              | times the error                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-12 | Software could write a bank     | Data         | Inactive-bank writes are        | ``swap_write_block``,          |
|       | whose swap was already armed,   | corruption   | refused from the arming of a    | ``eng_write_block``            |
|       | so a mixed set went on air      |              | swap until 16 advances after it |                                |
|       |                                 |              | took effect. A mode change also |                                |
|       |                                 |              | waits for an armed swap         |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-13 | A boundary period allowed as a  | Refresh      | The divisor option is removed.  | ``eng_late_swap``              |
|       | divisor of the refresh period   | target,      | A job released while the        |                                |
|       | delayed a swap past its         | isolation    | previous one of its path is     |                                |
|       | deadline and moved another      |              | unfinished is dropped as a miss |                                |
|       | path's capture                  |              | and its slot stays idle         |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-14 | A healthy path with no traffic  | Healthy path | Each segment's transmit power   | ``eng_no_signal``              |
|       | is quarantined for feedback     | locked out   | is checked too. Below           |                                |
|       | loss                            |              | ``ENG_TX_POWER_MIN`` the job    |                                |
|       |                                 |              | ends with a no-signal outcome   |                                |
|       |                                 |              | that is not a fault             |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-15 | A software swap request reached | Data         | The mode change also waits for  | ``eng_mode_write_edge``,       |
|       | the path in clock 0 of the slot | corruption   | a swap armed in clock 0 or 1    | ``eng_mode_held_edge``,        |
|       | of a change to ADAPT, or was    |              | and for a request held by a     | checker ``hld_sched_chk``      |
|       | held by a MONITOR capture and   |              | capture through its hand-over   |                                |
|       | handed over after it, so a set  |              | clock (section 6.8)             |                                |
|       | armed by software went on air   |              |                                 |                                |
|       | in ADAPT                        |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-16 | A ``SWAP_REQ``, inactive bank   | Data         | Writes performed in clock 1 of  | ``eng_mode_write_edge``,       |
|       | or coefficient store write in   | corruption   | a mode change are judged by the | ``unit/sched``, checker        |
|       | clock 1 of a change to ADAPT    |              | new mode (sections 6.8 and 7)   | ``hld_regs_chk``               |
|       | was judged by the old mode and  |              |                                 |                                |
|       | accepted                        |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-17 | Software read the last good     | Wrong vector | Each word is of the old or the  | ``eng_window_read``            |
|       | window while the health monitor | read back    | new vector, and two passes that |                                |
|       | updated it and got words of two |              | agree give a whole vector       |                                |
|       | vectors                         |              | (section 5.7)                   |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-18 | A GAIN_REF write in the clock   | Wrong gain   | The job takes GAIN_REF at its   | ``eng_gain_ref_latch``,        |
|       | of the gain latch, or a         |              | capture start. The latch writes | checker ``hld_eng_timing_chk`` |
|       | non-zero write before it, was   |              | only while GAIN_REF holds 0 and |                                |
|       | overwritten by the latched      |              | no write is performed in its    |                                |
|       | value                           |              | clock (sections 6.3 and 7)      |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-19 | A QUARANTINE_CLEAR near the     | Wrong delay  | Fixed decision and write clocks | ``eng_delay_clear``,           |
|       | held-delay decision of a        |              | after the capture end. A clear  | ``unit/align``                 |
|       | capture could leave HELD set or |              | in the decision clock acts      |                                |
|       | clear                           |              | after the capture's write       |                                |
|       |                                 |              | (sections 6.3 and 7)            |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-20 | Engine configuration written    | Bad set on   | A job takes its configuration   | ``eng_config_take``, checker   |
|       | during a job reached its        | air          | in clock 5 of its dispatch slot | ``hld_eng_config_chk``         |
|       | accumulation, solve or          |              | and keeps it through its solve  |                                |
|       | conversion part way, so one set |              | slot (sections 5.6 and 7)       |                                |
|       | mixed two configurations        |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-21 | An ENG_SLOT_LEN write in the    | Schedule     | Each slot takes its length in   | ``eng_slot_len_write``,        |
|       | last clock of a slot, or a      |              | its clock 0, the release rule   | ``eng_release_rule_write``,    |
|       | JOB_PERIOD, JOB_PHASE or        |              | is taken in clock 3 and the     | ``unit/sched``                 |
|       | JOB_DEADLINE write next to a    |              | deadline in clock 2 (sections   |                                |
|       | release, had no stated effect   |              | 5.6, 6.1 and 7)                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-22 | A CFR_COMMIT or shadow write in | EVM, model   | The commit is pending through   | ``cfr_commit_switch``, checker |
|       | the switch clock of a pending   | mismatch     | its switch clock, which refuses | ``hld_regs_chk``               |
|       | commit had no stated outcome    |              | such writes. The next clock     |                                |
|       |                                 |              | accepts them (sections 4.2 and  |                                |
|       |                                 |              | 7)                              |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-23 | An engine load into the bank of | Bad set on   | The load completes and its swap | ``eng_load_path_reset``,       |
|       | a path held in reset, or a path | air          | takes the first boundary beat   | ``eng_capture_path_reset``,    |
|       | reset that begins or ends       |              | after the reset. A capture of a | ``unit/dpd``                   |
|       | during the load, had no stated  |              | path in reset ends as an        |                                |
|       | outcome                         |              | overrun or a capture gap        |                                |
|       |                                 |              | (sections 3.1, 6.2 and 7)       |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-24 | The last good window had no     | Wrong vector | The window keeps its vector     | ``eng_good_window_modes``,     |
|       | stated content after the path   | read back    | through OFF, MONITOR and an     | checker ``hld_eng_config_chk`` |
|       | left ADAPT                      |              | engine reset until a            |                                |
|       |                                 |              | starting-vector load ends       |                                |
|       |                                 |              | without a fault (sections 5.7   |                                |
|       |                                 |              | and 7)                          |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-25 | A capture fault in the last six | Bad set on   | A job cut in capture ends in    | the six ``eng_late_*`` tests,  |
|       | clocks of its slot ended the    | air          | clock 7 of the next slot with   | ``unit/capture``,              |
|       | job as an overrun, so no swap   |              | the first capture result in     | ``unit/sched``                 |
|       | back was armed in ADAPT and the |              | time, and its swap back is      |                                |
|       | counters kept the overrun       |              | armed there (sections 6.1 and   |                                |
|       |                                 |              | 6.2)                            |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-26 | The model judged a capture in   | Model        | The alignment and the           | ``eng_align_end``,             |
|       | the clock in which it ended,    | mismatch     | accumulation end in fixed       | ``eng_reset_engine``, checkers |
|       | while the alignment needs its   |              | clocks after the capture end,   | ``hld_align_chk`` and          |
|       | own time, so a late good        |              | and section 6.7 states the last | ``hld_eng_timing_chk``         |
|       | capture had an outcome in the   |              | capture end that gives an       |                                |
|       | model and an overrun in the     |              | outcome (sections 6.3 and 6.7)  |                                |
|       | design                          |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-27 | A CFR commit whose switch       | Bad pulse    | The builder takes its target    | ``unit/builder`` (early        |
|       | sample came during the build of |              | bank at the build start and     | switch, two initial states),   |
|       | its bank spread the entries     |              | holds it to the build end, and  | checker ``hld_builder_chk``    |
|       | over both banks and marked      |              | the target reads null until its |                                |
|       | valid a bank whose first taps   |              | last entry is written. The path |                                |
|       | were never written since the    |              | never reaches the switch during |                                |
|       | reset                           |              | a build (section 4.2)           |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-28 | In a slot shorter than 35       | Lost jobs    | A slot is at least 64 clocks    | ``eng_short_slot``,            |
|       | clocks every release was lost,  |              | whatever ENG_SLOT_LEN holds,    | ``unit/sched``, checker        |
|       | because the release test of the |              | and the register reads back the | ``hld_eng_config_chk``         |
|       | next slot takes 34 clocks from  |              | value written (section 6.1)     |                                |
|       | clock 3, and lengths below 8    |              |                                 |                                |
|       | had no stated outcome           |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-29 | An engine reset that began in   | Model        | The reset wins over step 1: no  | ``eng_reset_arm_clock``,       |
|       | the clock in which step 1 arms  | mismatch     | swap is armed and the inactive  | ``eng_reset_load_end``,        |
|       | the swap of a finished load had |              | bank keeps the loaded set,      | ``eng_reset_solve_slot``       |
|       | no stated outcome, and the      |              | which software owns while the   |                                |
|       | model abandoned a load that the |              | effective mode is OFF (section  |                                |
|       | design had finished before the  |              | 3.1). The model keeps a load    |                                |
|       | reset                           |              | that ended before the reset     |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-30 | ENG_NMSE_CEILING read back its  | Register     | Signed fields read back         | ``signed_readback``,           |
|       | 16 bits without sign extension  | mismatch     | sign-extended (section 5.6).    | ``eng_regs``,                  |
|       | (0x0000F600 after rst_n)        |              | The testbench accepts only that | ``eng_config_take``            |
|       |                                 |              | form for every signed field     |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-31 | A second write of 1 to SWAP_REQ | Refused      | A held request is not armed and | ``swap_req_held_merge``,       |
|       | within four clocks of one that  | legal        | merges with a second one        | checker ``hld_path_regs_chk``  |
|       | a capture holds was refused,    | request      | (section 6.2), so it raises no  |                                |
|       | because every accepted request  |              | busy flag, no SWAP_ARMED and no |                                |
|       | raised the busy flag of a       |              | write block                     |                                |
|       | request about to be armed       |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-32 | Starting-vector jobs of two     | Data         | The starting vector is read in  | ``eng_start_pair_64``,         |
|       | paths dispatched in consecutive | corruption   | the solve slot and written into | ``_96``, ``_128``,             |
|       | slots of 64 to 128 clocks: the  |              | the set slot before it          | ``eng_start_vector_window``,   |
|       | copy of the second redirected   |              | converts. The solve window      | ``eng_start_vector_reset``,    |
|       | the rest of the first into its  |              | moves with the conversion       | ``unit/sched``                 |
|       | own set slot, and the solve     |              | (sections 5.7 and 6.8)          |                                |
|       | window moved before the         |              |                                 |                                |
|       | conversion                      |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-33 | A silent path whose transmit    | Healthy path | Outcomes of one clock rank as   | ``eng_silent_path``,           |
|       | and observed segments end in    | quarantined  | capture gap, no signal,         | ``eng_silent_path_healthy``,   |
|       | one clock was faulted with      |              | feedback loss, saturation       | ``eng_silent_same_clock``,     |
|       | feedback loss and quarantined   |              | (section 6.2), also in clock 7  | ``eng_silent_slot_end``,       |
|       |                                 |              |                                 | ``unit/capture``               |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-34 | A rst_n of exactly one clock:   | Run stopped  | Every checker register that a   | ``reset_one_clock_commit``,    |
|       | checker registers of the clock  | on legal     | property compares with is reset | ``reset_one_clock_states``,    |
|       | before the reset still held     | input        | or masked in the clock after a  | ``unit/builder``               |
|       | their old values, so properties |              | reset (section 3.1)             |                                |
|       | fired on legal input            |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-35 | A solve that ended in the last  | Data         | The boundary stops loads and    | ``unit/sched`` (solve ending   |
|       | clock of its solve slot         | corruption   | copies only. A save always runs | in the last clock)             |
|       | requested its save in clock 0   |              | to its end                      |                                |
|       | of the next slot, where the     |              |                                 |                                |
|       | boundary stop sent the store's  |              |                                 |                                |
|       | idle task back to idle, so the  |              |                                 |                                |
|       | save was lost and the path's    |              |                                 |                                |
|       | next job loaded an old set      |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-36 | A save that ran on past the     | Data         | The clear waits for the last    | ``eng_solve_at_slot_end``,     |
|       | boundary had its source, the    | corruption   | word of the save. The save ends | ``unit/sched``                 |
|       | solved vector, cleared by the   |              | by clock 130 of the slot and a  |                                |
|       | next job's solve start, so the  |              | solve writes no entry before    |                                |
|       | saved set and the solve window  |              | clock 161                       |                                |
|       | read zeros in their later       |              | (``a_save_source_held`` of      |                                |
|       | entries                         |              | ``hld_sched_store_chk``)        |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-37 | A starting vector whose         | Data         | The conversion starts once      | ``eng_start_fault_small_0`` to |
|       | conversion faulted in its first | corruption   | every word is in the set slot.  | ``_3``,                        |
|       | entries ended the conversion    |              | A copy cut by the slot boundary | ``eng_start_fault_keep``,      |
|       | while the copy still wrote its  |              | starts no conversion and ends   | ``eng_start_fault_window_32``, |
|       | set slot, so the solve window   |              | as an overrun (sections 5.7 and | ``eng_start_fault_random``,    |
|       | moved onto a half-written slot  |              | 6.7)                            | ``unit/sched``                 |
|       | and, on the copy into the slot  |              |                                 |                                |
|       | the window showed, back onto    |              |                                 |                                |
|       | the kept vector. A bound        |              |                                 |                                |
|       | checker stopped the run         |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-38 | An engine reset within about    | Data         | A store requested before the    | ``eng_reset_save``,            |
|       | 130 clocks of the end of a      | corruption   | first clock of the reset runs   | ``unit/sched``, checker        |
|       | refresh cut the store of its    |              | to its end through the reset    | ``hld_sched_store_chk``        |
|       | solved vector. The solve window |              | and moves the solve window. The |                                |
|       | kept the old vector, or showed  |              | vector of a job that ends in    |                                |
|       | words of both when the new      |              | that first clock is not stored  |                                |
|       | vector went into the slot that  |              | (sections 3.1 and 5.7)          |                                |
|       | the window showed               |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-39 | A starting-vector load that     | Data         | The last good slot and its      | ``eng_reset_judge``,           |
|       | ended in the first clock of an  | corruption   | valid flag of each path hold in | ``unit/sched``, checker        |
|       | engine reset, or a health       |              | every clock of an engine reset  | ``a_good_held_in_reset``,      |
|       | judgment of a candidate in that |              | (sections 3.1 and 5.7)          | ``eng_reset_load_end_windows`` |
|       | clock, still moved the last     |              |                                 |                                |
|       | good vector of its path, while  |              |                                 |                                |
|       | the reset cleared the job's     |              |                                 |                                |
|       | outcome and held the solve      |              |                                 |                                |
|       | window. The last good window    |              |                                 |                                |
|       | then showed the new vector and  |              |                                 |                                |
|       | the solve window the old one    |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+
| DR-40 | A job cut in capture that ended | Wrong bank   | The clock-7 end of a job is     | ``eng_reset_late_swap``,       |
|       | in clock 7 of the next slot     | on air       | abandoned in the first clock of | ``eng_reset_late_end``,        |
|       | with a capture fault still      |              | an engine reset and arms        | ``unit/sched``, checker        |
|       | armed its swap back when an     |              | nothing (sections 3.1 and 6.2)  | ``a_no_arm_in_reset``          |
|       | engine reset began in that      |              |                                 |                                |
|       | clock. The armed swap outlived  |              |                                 |                                |
|       | the reset and took the next     |              |                                 |                                |
|       | boundary beat, while the job's  |              |                                 |                                |
|       | outcome and fault were cleared  |              |                                 |                                |
+-------+---------------------------------+--------------+---------------------------------+--------------------------------+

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
