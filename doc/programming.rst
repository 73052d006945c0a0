.. ===========================================================================
.. programming.rst : Headland-DFE programming sequences
.. ===========================================================================

==================================
Headland-DFE Programming Sequences
==================================

1. Static coefficients
======================

A path runs with software-loaded predistortion tables when its mode is OFF,
which it is after reset. The sequence below loads a set and applies it at a
chosen boundary.

1. Write ``BOUNDARY_PERIOD`` and ``BOUNDARY_OFFSET`` of the path.
2. Write ``DPD_TERM_CFG[t]`` for every term (enable, signal delay, envelope
   delay). The writes go to the inactive bank.
3. For every term ``t`` and entry ``i``, write the I part to
   ``DPD_LUT_STAGE`` and then the Q part to ``DPD_LUT[t][i]``.
4. Write 1 to ``SWAP_REQ``. The swap takes effect at the next boundary beat,
   which ``SWAP_INDEX`` and the ``SWAP_DONE`` interrupt report.

The ``DPD_TERM_CFG`` and ``DPD_LUT`` writes of steps 2 and 3 are refused
while ``PATH_STATUS.DPD_WRITE_BLOCKED`` is set, so software waits for it to
clear before it loads the next set.

2. Carrier retune
=================

The crest-reduction settings of a path change together at a switch sample.

1. Wait until ``PATH_STATUS.COMMIT_PENDING`` is clear.
2. Write ``CFR_THRESH1``, ``CFR_THRESH2``, ``CAR_CTRL``, ``CAR_FREQ``,
   ``CAR_WEIGHT`` and ``CAR_PROTO`` of the carriers that change. The budget
   weight of a carrier is its EVM budget in units of 0.001 %.
3. Write 1 to ``CFR_COMMIT`` and read ``SWITCH_INDEX``. Peaks from that
   sample index on use the new settings, and ``CFR_SWITCH`` is raised when
   the switch sample is reached.

3. Adaptation bring-up
======================

The adaptation engine refreshes the tables of every path in ADAPT.

1. Write the engine settings: ``ENG_SLOT_LEN`` (long enough for the work of
   a slot at the chosen number of basis functions), ``ENG_SETTLE``,
   ``ENG_OBS_OFFSET`` (so that the loop delay lies about 32 samples into the
   lag search), ``ENG_NUM_BASIS``, ``ENG_BASIS[j]``, ``ENG_TERM_CFG[t]``,
   ``ENG_MU``, ``ENG_LAMBDA`` and the health thresholds.
2. Write the schedule of each path (``JOB_PERIOD``, ``JOB_DEADLINE``,
   ``JOB_PHASE``) and, if the loop gain is known, ``GAIN_REF``. A
   ``GAIN_REF`` of 0 latches the measured gain at the first ADAPT capture.
3. Write the starting vector of each path into the coefficient store.
4. Write ``MODE`` = 1 (MONITOR) and check ``LAST_NMSE`` and ``JOB_STATUS``
   over a few refreshes to confirm that the feedback is aligned. With a
   ``GAIN_REF`` of 0 MONITOR reports 0 dB, so confirm the alignment by
   ``JOB_STATUS`` and ``ENG_DELAY``, or write the known loop gain to
   ``GAIN_REF`` first.
5. Write ``MODE`` = 2 (ADAPT). The first job loads the starting vector, and
   later jobs refine it. ``COMPLETE_COUNT`` and ``LAST_NMSE`` follow the
   progress.

The engine settings may be changed while the engine runs. Each job takes
them in clock 5 of its dispatch slot and keeps them through its solve, so a
change reaches the next job whole and never part of a running one. A new
``ENG_SLOT_LEN`` takes effect at the next slot boundary. A ``GAIN_REF``
written while a job latches the gain wins over the latch.

4. Fault recovery
=================

A job fault raises ``JOB_FAULT`` and its code is in ``JOB_STATUS``. A
rolled-back candidate is replaced by the last good set without software
action. After ``ENG_FAULT_LIMIT`` consecutive faults the path is quarantined
with its last good set applied and raises ``QUARANTINE``. Software then
checks the feedback (observation switch, PA, ``ENG_OBS_POWER_MIN``) and
writes 1 to ``QUARANTINE_CLEAR`` to resume the jobs of the path. Deadline
misses raise ``DEADLINE_MISS`` and are counted in ``MISS_COUNT``, and
``MIN_SLACK`` shows how close the schedule came to a miss.

5. Settings in operation
========================

The engine settings may be written while the paths run, and every write is
accepted. A job keeps the settings that it took at the start of its
capture until it ends, its solve slot included, so a change reaches the
first job whose capture starts after the write, and a job in flight never
mixes old and new settings. A new ``ENG_SLOT_LEN`` sets the length of the first slot
that starts after the write.

A path taken out of ADAPT keeps its last good vector in the last good
window, so software can read the set that was last judged good and write
it back as the starting vector before the path returns to ADAPT.
