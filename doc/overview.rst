.. ===========================================================================
.. overview.rst : Headland-DFE design overview
.. ===========================================================================

==============================
Headland-DFE Design Overview
==============================

1. Design
=========

Headland-DFE is a transmit digital front end for a four-antenna 5G NR radio.
Each of its four paths carries two carriers through peak-cancellation crest
reduction, a 2x half-band interpolator and a look-up-table predistortion
actuator, and leaves at two samples per clock towards the DAC. A shared
adaptation engine observes one power amplifier at a time through a switched
observation receiver and refreshes that path's predistortion tables.

The block runs on one clock of 368.64 MHz (three times the NR base rate of
122.88 MHz) and is written for the ASAP7 PDK.

.. code-block:: text

   s_axis_tx[p] -> in slice -> CFR 1 -> CFR 2 -> half-band x2 -> DPD -> out slice -> m_axis_dac[p]
                                 ^        ^                        ^  |
                          pulse banks (builder)            LUT banks  | capture tap
                                                                      v
   s_axis_obs ----> capture -> alignment -> correlation -> Cholesky -> LUT load (to path p)
   obs_path_sel <-- scheduler (EDF) and health monitor
   s_axil, irq <--> register file

2. Units
========

The units and their instances are listed in the table below.

+------------------------------+-----------+---------------------------------------------+
| Module                       | Instances | Function                                    |
+==============================+===========+=============================================+
| ``hld_dfe_top``              | 1         | Top level                                   |
+------------------------------+-----------+---------------------------------------------+
| ``hld_dfe_top_write_select`` | 1         | Owner select of each path's predistortion   |
|                              |           | term and table write ports                  |
+------------------------------+-----------+---------------------------------------------+
| ``hld_tx_path``              | 4         | One transmit path                           |
+------------------------------+-----------+---------------------------------------------+
| ``hld_tx_path_control``      | 1 per     | Advance enable, slice handshakes, sample    |
|                              | path      | index and the input and output registers    |
+------------------------------+-----------+---------------------------------------------+
| ``hld_stream_fifo2``         | 2 per     | Two-entry input and output slices           |
|                              | path      |                                             |
+------------------------------+-----------+---------------------------------------------+
| ``hld_cfr_stage``            | 2 per     | Peak detection, CORDIC excess, pool of 8    |
|                              | path      | pulse generators, clip fallback             |
+------------------------------+-----------+---------------------------------------------+
| ``hld_pulse_builder``        | 1 per     | Composite pulse from the carrier settings,  |
|                              | path      | two banks, commit and switch                |
+------------------------------+-----------+---------------------------------------------+
| ``hld_halfband``             | 1 per     | 23-tap half-band, 2x                        |
|                              | path      |                                             |
+------------------------------+-----------+---------------------------------------------+
| ``hld_dpd_actuator``         | 1 per     | 8-term GMP actuator, two LUT banks, swap at |
|                              | path      | a boundary beat                             |
+------------------------------+-----------+---------------------------------------------+
| ``hld_regfile``              | 1         | AXI4-Lite registers, counters, interrupt    |
+------------------------------+-----------+---------------------------------------------+
| ``hld_ram_1r1w``,            |           | RAM wrappers, mapped to the ASAP7 macros    |
| ``hld_ram_sp``               |           | when ``HLD_ASAP7_MACROS`` is defined        |
+------------------------------+-----------+---------------------------------------------+

3. Transmit path
================

3.1 Flow control
----------------

A path is one pipeline with a single advance enable, which is 1 whenever the
two-entry output slice has room. The enable comes from registers only, so
DAC backpressure never reaches the input port combinationally. When the
path advances with no input sample waiting, a zero sample marked empty is
inserted. Empty samples are counted and never reach the DAC, so the
latency of every real sample stays 122 clocks whatever the gaps.

3.2 Latency budget
------------------

The latency of each section in clocks at continuous flow is given in the
table below.

+-------------------------+---------+
| Section                 | Clocks  |
+=========================+=========+
| Input slice             | 1       |
+-------------------------+---------+
| Input register          | 1       |
+-------------------------+---------+
| CFR stage 1             | 45      |
+-------------------------+---------+
| CFR stage 2             | 45      |
+-------------------------+---------+
| Half-band interpolator  | 12      |
+-------------------------+---------+
| DPD actuator            | 16      |
+-------------------------+---------+
| Output register         | 1       |
+-------------------------+---------+
| Output slice            | 1       |
+-------------------------+---------+
| Total                   | 122     |
+-------------------------+---------+

3.3 Crest reduction
-------------------

A stage takes a sample as a peak when its power exceeds the threshold and is
a local maximum. The excess over the threshold circle is found by a
16-iteration CORDIC whose vectoring decisions rotate the threshold
amplitude into the direction of the sample, so no divider or square root
is needed and the detection fits in the budget of 15 clocks. The excess
is handed to the lowest-numbered free generator of a pool of eight. A
generator multiplies the excess by the 48-tap composite pulse and
subtracts it from the delayed signal, centred on the peak. When all eight
are busy the peak sample alone is clipped to the threshold and counted.

The composite pulse is the sum of each enabled carrier's prototype,
shifted to the carrier frequency and weighted by the carrier's EVM budget,
so the cancellation noise falls into the carriers that can afford it. The
builder computes a new pulse into the inactive bank after a commit and
switches new peaks to it at a fixed sample index, while pulses already in
flight finish with the bank they started with.

3.4 Interpolation and predistortion
-----------------------------------

The half-band passes the input sample as the first output lane and
computes the midpoint sample with six symmetric coefficient pairs. The
actuator applies up to eight memory-polynomial terms indexed by the exact
magnitude of the delayed samples. Each lane reads its own copy of every
term table, so both lanes are served every clock. A new coefficient set is
loaded into the inactive bank and armed, and it takes effect for whole
beats at the path's boundary beat.

4. Adaptation engine
====================

4.1 Units
---------

The engine units are listed in the table below.

+----------------------------+----------------------------------------------------+
| Module                     | Function                                           |
+============================+====================================================+
| ``hld_engine``             | Engine top, capture buffers                        |
+----------------------------+----------------------------------------------------+
| ``hld_engine_control``     | Observation ready, buffer and load port routing,   |
|                            | hold of software swaps during a capture            |
+----------------------------+----------------------------------------------------+
| ``hld_eng_regs``           | Engine registers and windows                       |
+----------------------------+----------------------------------------------------+
| ``hld_eng_regs_window``    | Window reads and the coefficient store write queue |
+----------------------------+----------------------------------------------------+
| ``hld_eng_sched``          | Slots, EDF dispatch, job sequence, health monitor, |
|                            | coefficient store                                  |
+----------------------------+----------------------------------------------------+
| ``hld_eng_capture``        | Observation select, settling, 4,096-sample capture |
|                            | and segment checks                                 |
+----------------------------+----------------------------------------------------+
| ``hld_eng_align``          | 65-lag correlation, fractional delay, gain, error  |
|                            | write-back and NMSE                                |
+----------------------------+----------------------------------------------------+
| ``hld_eng_align_buffer``   | Buffer reads and write-back of the alignment, read |
|                            | tags and the delay estimate                        |
+----------------------------+----------------------------------------------------+
| ``hld_eng_corr``           | Basis generation, fit target, 16 complex MACs and  |
|                            | the block floating point normal equations          |
+----------------------------+----------------------------------------------------+
| ``hld_eng_corr_control``   | Job control, entry walk, pass data and buffer      |
|                            | ports of the accumulator                           |
+----------------------------+----------------------------------------------------+
| ``hld_eng_solver``         | Equilibration, Cholesky, substitution, conversion  |
|                            | to LUT entries and the load of the inactive bank   |
+----------------------------+----------------------------------------------------+

The solver is divided into the modules listed in the table below. The
sequencer, the row reader and the datapath share one working RAM port,
which the sequencer drives.

+------------------------------+--------------------------------------------------+
| Module                       | Function                                         |
+==============================+==================================================+
| ``hld_eng_solver``           | Solver top, working RAM                          |
+------------------------------+--------------------------------------------------+
| ``hld_eng_solver_front``     | Normal equation read, equilibration and          |
|                              | regularization                                   |
+------------------------------+--------------------------------------------------+
| ``hld_eng_solver_control``   | Sequence of the factor, the substitutions, the   |
|                              | new vector and the conversion                    |
+------------------------------+--------------------------------------------------+
| ``hld_eng_solver_reader``    | Row read addresses and read data tags            |
+------------------------------+--------------------------------------------------+
| ``hld_eng_solver_datapath``  | Dot products, pivot, square root, reciprocal,    |
|                              | scaling, coefficient rounding and vector caches  |
+------------------------------+--------------------------------------------------+
| ``hld_eng_solver_conv``      | Conversion to LUT entries and load of the        |
|                              | inactive bank                                    |
+------------------------------+--------------------------------------------------+
| ``hld_eng_solver_select``    | Cache vector reads of the front end and the      |
|                              | conversion, job clear                            |
+------------------------------+--------------------------------------------------+

4.2 Slot budget
---------------

A job captures, aligns and accumulates in its dispatch slot and solves in
the next one. The clocks each step takes, as measured by the unit
testbenches, are given in the table below against the default slot of
180,000 clocks.

+-------------------------------+----------------+-----------------------------+
| Step                          | Clocks         | Measured by                 |
+===============================+================+=============================+
| Settling and capture          | about 2,400    | ``make test``, unit capture |
|                               | plus the wait  |                             |
|                               | for the path   |                             |
+-------------------------------+----------------+-----------------------------+
| Alignment                     | 13,620 for     | ``make test``, unit align,  |
|                               | every capture  | checks ``end_clock``        |
+-------------------------------+----------------+-----------------------------+
| Accumulation, 32 basis        | 140,718        | ``make test``, unit corr    |
| functions                     |                |                             |
+-------------------------------+----------------+-----------------------------+
| Solve, conversion and load,   | 34,764 with an | ``make test``, unit solver  |
| 32 basis functions            | immediate NE   |                             |
|                               | source         |                             |
+-------------------------------+----------------+-----------------------------+

The alignment starts 8 clocks after the capture end, so it ends in the
same clock after it for every capture, and the accumulation takes the same
clocks for every job of a basis count. The dispatch slot therefore needs
about 157,000 of its 180,000 clocks at 32 basis functions.
