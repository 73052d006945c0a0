.. ===========================================================================
.. verification.rst : Headland-DFE top-level test plan
.. ===========================================================================

=======================================
Headland-DFE Top-Level Verification
=======================================

1. Testbench
============

The top-level testbench (``hld_tb``) is one Verilator build of
``hld_dfe_top`` with the bound checkers, driven by a C++17 harness. Every
test starts from random initial state (``+verilator+rand+reset+2``, with the
random seed taken from the test seed), runs with assertions enabled and
applies ``rst_n`` before its first access.

The harness contains the following parts:

* one input driver per path, with random gaps and timed pauses;
* one DAC sink per path, with random or held-off ``m_axis_dac_tready``;
* an observation stream driver with random ``s_axis_obs_tvalid`` and data,
  used while no test needs the PA chain;
* a PA chain for the engine tests. Each DAC stream feeds the PA model of its
  path (``HldPaPath``), the receiver model (``HldObsReceiver``) selects the
  PA named by ``obs_path_sel`` with its switch transient and ADC, and a cable
  delay of 46 clocks brings the beat to ``s_axis_obs``. Per path, the
  feedback can be made to vanish or be overdriven into saturation, and
  ``tvalid`` can be given random gaps;
* an AXI4-Lite master with one write and one read in flight, address and
  data presented in either order after random delays, and random ``bready``
  and ``rready``. It takes every address from the software register map
  header and records the clock in which each write is performed and each
  read is sampled;
* a scoreboard per path, a model of the global registers and two engine
  references.

The scoreboard runs the transaction-level model of one path
(``HldTxPathModel``) for each path in step with the design. A write is
passed to the model in the clock in which the register file performs it,
which is the clock after both the address and the data are held. In every
clock the scoreboard compares ``s_axis_tx_tready``, ``m_axis_dac_tvalid``
and, on a valid beat, both lanes of ``m_axis_dac_tdata`` with the model, and
the response and data of every AXI4-Lite read and write with the model's
``reg_read`` and ``reg_write``.

A second reference, written for the testbench from the specification alone,
covers a path whose crest reduction has no active threshold: flow control,
half-band interpolator, predistortion actuator and every path register. It
runs next to the model in the tests marked "linear" in section 3, so two
independent implementations check the same ports. Any disagreement between
the two references fails the test. The linear reference withdraws when a
pulse bank with a non-zero threshold is switched in.

The fixed-point engine model (``HldEngineModel``) runs in every clock after
the four path models, on the same observed beats as the design. It receives
each engine register write in the clock in which it is performed, loads the
inactive banks of the path models and arms their swaps, so every DAC beat of
an engine-loaded set is checked through the path scoreboard.

The model runs the boundary steps, the capture start, the settling count
and the hand-over of a held swap request in the slot clocks of sections 6.1
and 6.2, so it predicts the capture start from the stimulus and the
registers alone. ``obs_path_sel`` is compared with the model in every clock,
and ``CAPTURE_INDEX`` like every other engine register.

A path is healthy unless its test faults or starves it on purpose and
marks it so. In every test the harness fails a healthy path that counts a
deadline miss (from the model's miss events, and from ``MISS_COUNT`` read
from the design at the end of every engine test) or that stays in ADAPT
for more than 737,280 clocks (2 ms) between two swaps. The first swap
after the path entered ADAPT loads the starting vector and may take twice
that time. An engine reset or a mode other than ADAPT starts the count
again.

The engine status registers and counters (``JOB_STATUS``, ``LAST_NMSE``,
``CAPTURE_INDEX``, ``ENG_STATUS``, ``MIN_SLACK``, ``GAIN_REF``,
``FAULT_COUNT``, ``MISS_COUNT`` and ``COMPLETE_COUNT``) may change at any
clock of the slot in which their work ends. A read of one of them is
therefore compared after the model has processed the next slot boundary,
and it passes when the design returns the model's value at the start of
that slot, at the read or at the end of that slot. The model publishes the
results of a capture as soon as the capture ends, so a slot cut short by
an engine reset still offers them. The fields of ``ENG_STATUS`` are
compared one by one, because each may change at its own clock. A read sampled in the first 8 clocks
of a slot belongs to the slot that just ended, so the model's value in the
last clock of that slot is accepted as well. A mismatch names the register
and its address, and every engine register gets a failure line of its own.

A second
engine reference, written for the testbench from the specification alone,
covers the engine registers, the slot counter and the observation port while
every path is OFF, and withdraws at the first other MODE write. Where both
are valid, any disagreement between them fails the test.

The global registers and the interrupt are checked against a model of
section 5.4 of the specification. Interrupt events are taken from the
path references: an underflow or clip counter that counts, a change of
``PATH_STATUS.DPD_BANK`` or ``PATH_STATUS.CFR_BANK``, and the job fault,
quarantine and deadline-miss events of the engine model.

The checks made in every clock of every test are listed in the table below.

+-----------------------------------+-----------------------------------------------+
| Check                             | Expected value                                |
+===================================+===============================================+
| Path ports, all four paths        | Path reference, ``m_axis_dac_tvalid`` low     |
|                                   | during ``rst_n``                              |
+-----------------------------------+-----------------------------------------------+
| ``awready``, ``wready``,          | 1 while no address, no data or no read is     |
| ``arready``                       | held, including the first clock after         |
|                                   | ``rst_n``                                     |
+-----------------------------------+-----------------------------------------------+
| ``bvalid``                        | From the clock after the write is performed   |
|                                   | to the B handshake                            |
+-----------------------------------+-----------------------------------------------+
| ``rvalid``                        | From two clocks after the AR handshake to the |
|                                   | R handshake. For the engine windows it rises  |
|                                   | between 2 and 64 clocks after the handshake   |
|                                   | and stays high to the R handshake             |
+-----------------------------------+-----------------------------------------------+
| Read data                         | Path, global or engine reference. Engine      |
|                                   | window data may be the value at the sampling  |
|                                   | clock or at the clock in which ``rvalid``     |
|                                   | rises. A last good window word sampled from   |
|                                   | the end of a capture of its path to the end   |
|                                   | of that dispatch slot may also be the word of |
|                                   | the vector before the health monitor's update |
+-----------------------------------+-----------------------------------------------+
| Engine status registers and       | Model value at the read or at the end of the  |
| counters                          | slot, compared after the slot boundary        |
+-----------------------------------+-----------------------------------------------+
| ``irq``                           | OR of ``IRQ_RAW & IRQ_ENABLE``                |
+-----------------------------------+-----------------------------------------------+
| ``s_axis_obs_tready``             | 1 while ``CTRL.ENGINE_RESET`` is 0, including |
|                                   | the first clock after ``rst_n``               |
+-----------------------------------+-----------------------------------------------+
| ``obs_path_sel``                  | Engine reference in every clock               |
+-----------------------------------+-----------------------------------------------+
| Healthy paths                     | No deadline miss, a swap at least every       |
|                                   | 737,280 clocks while in ADAPT                 |
+-----------------------------------+-----------------------------------------------+
| ``ENG_STATUS``                    | Every field except the busy bits [2] and [5], |
|                                   | which are not compared                        |
+-----------------------------------+-----------------------------------------------+
| Assertions of the bound checkers  | None fails                                    |
+-----------------------------------+-----------------------------------------------+

2. Running the tests
====================

The testbench is built and run from the top of the repository. The build
script adds the checker list and the model sources when they are present.

.. code-block:: sh

   dv/tb/build.sh
   build/tb/obj/hld_tb --all +verilator+rand+reset+2
   build/tb/obj/hld_tb --test swap --seed 7 +verilator+rand+reset+2
   build/tb/obj/hld_tb --list
   build/tb/obj/hld_tb --runs

``--all`` runs every test on each of its fixed seeds, prints one ``PASS``
or ``FAIL`` line per run with the figures the run measured and one line per
kind of failure, and ends with ``hld_tb: N passed, N failed``. The exit
status is 1 when any run fails. ``--runs`` lists every test with each of
its seeds, one pair per line. Every run prints the count of each cover
point before its closing line.

``make test`` builds the testbench with ``build.sh`` and runs each pair of
``--runs`` in a process of its own, ``JOBS`` processes at a time, each
limited to ``RUN_TIMEOUT`` seconds (600 by default). The pairs listed in
``dv/tb/long_runs.txt`` start first, longest first, and the others follow in
list order. The seconds of every run are written to ``durations.txt`` in the
build folder, from which that list is kept. The top-level runs start before
the unit testbenches and the model self-tests, which run beside them. The
outputs are joined in list order into one ``hld_tb`` result, with the cover
counts summed and the coverage result added. A process that times out or
ends without its closing line counts as a failed run with a ``FAIL`` line of
its own. In ``taskset -c 0,1 bash .ci/run`` on two cores, the coverage
stage took 4,270 s beside the other stages, and the whole run 4,276 s and
about 8,460 s of processor time (the known issues give the conditions).
A test that needs
the model fails when the model is not built in. Every run has a cycle
watchdog, and every transaction and drain has its own, and an expired
watchdog fails the run. Setting ``HLD_TB_TRACE`` prints the AXI4-Lite and
stream handshakes of every clock on standard error.

A run whose standard output or error holds an assertion message
(``%Error``, ``%Fatal`` or ``Assertion failed``) fails, even when its own
checks passed, because a bound checker must never fire on legal stimulus.
The same rule applies to every unit testbench.

``HLD_TB_MACROS=1`` builds the testbench on the ASAP7 memory macro branch
(``HLD_ASAP7_MACROS``) with the macro models of ``dv/models``. ``make test``
builds it under ``build/tb_macros`` and runs the tests of ``MACRO_TESTS`` in
``scripts/run_tests.sh`` on it with seed 1, reported as
``hld_tb_macros/<test>``. ``swap`` reaches the actuator tables through
``hld_ram_1r1w``, and ``eng_regs``, the starting-vector window tests and
``eng_reset_load_end_windows`` reach the engine stores through
``hld_ram_sp``. ``eng_period_zero`` loads the actuator tables of its
ADAPT jobs through ``hld_ram_1r1w``.

The crest factor tests call ``dv/scripts/gen_waves.py`` and
``dv/scripts/metrics.py`` and write their waveforms and DAC records under
``build/tb/waves``. The engine tests write their solver dumps under
``build/tb/eng``. ``HLD_TB_BUILD`` moves the build folder of ``build.sh``
and of the test script, and with it these outputs.

The engine tests use the PA models of ``hld_pa_model.h`` and a periodic
multitone of 8,192 samples at 368.64 MS/s with tones up to 36 MHz, driven
on every clock with the DAC always ready. ACLR is the worse of the two
adjacent 80 MHz channels against the main channel, from a Welch estimate
with a Hann window of 4,096 points on the PA output at 737.28 MS/s.

The output NMSE is the power of the residual of the PA output after the
best five-tap linear fit of the actuator input, relative to the power of
the fit. The PA output is taken after the loop delay and gain of the PA
model. The five taps are consecutive whole-sample lags of the PA output
behind the actuator input. Every placement with lags from 0 to 128 samples
is fitted on the same samples, from sample 128 to the end of the record,
and the placement with the lowest residual is the best. A best placement
at either end of that range fails the test. The same measure is applied
to the record of the top-level run and to that of the double-precision
loop. The PA output of the top-level record lags by about 67 samples, 36
more than in the double-precision record because of the actuator and
output stages.

Basis entry ``j`` is term ``j/4`` at power ``j mod 4``. Most engine tests
use 4 basis functions (term 0, powers 0 to 3), the linearization and solver
tests use 8 (terms 0 and 1), the random test 1 to 8 and the refresh test
32. The linearization tests use the basis sets and registers of the
recommended configuration (section 6.9 of the interface specification)
instead.

``ENG_LAMBDA`` is 0 in every engine test except the linearization tests,
which use the recommended 64, and two more. The solver test runs
its second seed at 200. The refresh test uses 64, which adds 2^-10 of the
unit diagonal. At 32 basis functions the delayed high powers are nearly
collinear and a Cholesky pivot can fall to the rounding level of the 2^30
scale, which the solver reports as a fault. With the ridge every pivot stays
at least 2^20 LSB above that level. Because the ridge is centred on the
applied vector, it damps the change of the coefficients from one refresh
to the next and does not shrink them.

Every engine test sets ``ENG_SLOT_LEN`` to the work of a dispatch slot at
its basis count plus 10 % and 2,000 clocks, rounded up to 1,000 clocks. The
work is the capture end ``e`` plus 13,628 clocks to the alignment end plus
``C(N)`` of section 6.3 of the interface specification, taken from the
engine model, which holds the one copy of that table. ``e`` is bounded by
clock 6, the ``ENG_SETTLE`` beats, the ``ENG_OBS_OFFSET`` clocks and the
2,048 beats of the observed window, which holds for a path that advances
in every clock with every observed beat valid (2,374 at the reset values).
The refresh test keeps the default slot, the timing tests size their own
slots, and the overrun case uses a 2,000-clock slot on purpose. The slot
lengths are given in the table below. Setting ``HLD_TB_ENG_SLOT`` replaces
them, to find the slot that the design needs.

+----------------------+--------------------+
| Basis functions      | ``ENG_SLOT_LEN``   |
+======================+====================+
| 1                    | 33,000             |
+----------------------+--------------------+
| 4                    | 42,000             |
+----------------------+--------------------+
| 8                    | 59,000             |
+----------------------+--------------------+
| 24                   | 138,000            |
+----------------------+--------------------+
| 32 (linearization)   | 175,000            |
+----------------------+--------------------+
| 32 (refresh test)    | 180,000            |
+----------------------+--------------------+

2.1 Linearization study
-----------------------

The fixed-point loop was compared with the double-precision loop by taking
its stages into fixed point one at a time, in the order of the engine.
``make -C dv/model study`` runs the study, which is the block loop of one
path in ``engine_selftest --table``. Each capture is cut at a new place from
a periodic record of 32,768 samples at 737.28 MS/s (band edge 36 MHz, RMS
8,000), the actuator runs over the whole record with the set applied, and
the observation is the PA model output after its loop delay, gain and
mixer, quantized by the 16-bit ADC. Every row uses the recommended
configuration of the interface specification (section 6.9, 24 basis
functions, ``ENG_MU`` 0x8000, ``ENG_LAMBDA`` 64) and no health monitor.
The output NMSE of the set applied after six refreshes is given in dB in
the table below for the four paths at both operating points.

+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Arithmetic in fixed point up to       | Mild 0 | 1     | 2     | 3     | Hard 0 | 1     | 2     | 3     |
+=======================================+========+=======+=======+=======+========+=======+=======+=======+
| Double precision, own held delay      | -65.6  | -65.3 | -64.4 | -63.1 | -52.6  | -49.4 | -49.2 | -49.0 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Delay estimate, 1/32 sample, held     | -65.8  | -65.3 | -64.4 | -63.2 | -52.6  | -49.4 | -49.1 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Fractional-delay filter               | -65.6  | -65.1 | -64.5 | -63.1 | -52.6  | -49.5 | -49.2 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Gain CORDIC and error                 | -65.6  | -65.1 | -64.5 | -63.1 | -52.6  | -49.5 | -49.2 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Accumulator, block floating point     | -65.6  | -65.1 | -64.5 | -63.1 | -52.6  | -49.5 | -49.2 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Equilibration and regularization      | -65.6  | -65.1 | -64.5 | -63.1 | -52.6  | -49.5 | -49.2 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Cholesky and substitution             | -65.6  | -65.1 | -64.5 | -63.1 | -52.6  | -49.5 | -49.2 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Conversion, LUT and actuator rounding | -65.6  | -65.1 | -64.4 | -63.1 | -52.7  | -49.5 | -49.2 | -49.2 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| All fixed, delay estimated afresh     | -64.6  | -62.9 | -63.0 | -61.0 | -52.4  | -49.2 | -48.9 | -48.4 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| All fixed, ridge towards zero         | -46.2  | -46.1 | -46.6 | -45.8 | -46.4  | -45.5 | -45.5 | -45.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+

Once both loops hold their delay and the double-precision loop applies
the ridge of the solver (``ENG_LAMBDA`` on the power-of-4 equilibrated
diagonal), the whole fixed-point chain is within 0.2 dB of double
precision on every path at both points, and no stage costs more than that.
The held 1/32-sample delay matches the exact held delay, because the memory
terms absorb a constant delay error of up to 1/64 sample, so no finer step
is needed. An estimate taken afresh at every capture costs up to 2.4 dB in
the block loop. In the closed loop with the health monitor it cost more,
because a converged candidate measured at a delay one step away was rolled
back. The largest loss was the regularization towards
zero, which shrank the whole vector at every refresh and cost up to 19 dB.
Section 6.5 of the interface specification now centres it on the applied
vector. The fill above the highest bin of the capture was a second limit
shared by both loops: the peaks of the traffic above that bin were left
uncorrected, and the ACLR improvement of two paths stayed near 15 dB.
Section 6.4 now fills from a quarter above the highest bin.

The record above is generated at the DAC rate. At the actuator input the
traffic has passed the half-band interpolator, whose images near half the
DAC rate reach the observation. ``--halfband`` (the second run of the
make target) interpolates the record by the half-band of the path first.
The fractional-delay filter cannot follow those images, and it then costs
up to 1.2 dB of output NMSE and about 3.5 dB of in-loop NMSE at the mild
point, as the table below shows. The stages between the rows shown change
nothing by more than 0.1 dB. A 16-tap filter recovered only 0.8 dB of the
in-loop loss, so it was not adopted.

+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Arithmetic in fixed point up to       | Mild 0 | 1     | 2     | 3     | Hard 0 | 1     | 2     | 3     |
+=======================================+========+=======+=======+=======+========+=======+=======+=======+
| Double precision, own held delay      | -65.5  | -65.1 | -64.3 | -63.1 | -52.3  | -49.1 | -49.0 | -49.0 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Delay estimate, 1/32 sample, held     | -65.6  | -65.0 | -64.3 | -63.2 | -52.3  | -49.0 | -48.9 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Fractional-delay filter               | -64.8  | -63.9 | -63.9 | -63.1 | -52.2  | -49.1 | -49.0 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+
| Conversion, LUT and actuator rounding | -64.8  | -63.8 | -63.9 | -63.1 | -52.2  | -49.1 | -49.0 | -49.1 |
+---------------------------------------+--------+-------+-------+-------+--------+-------+-------+-------+

The closed loop of ``engine_selftest`` (``recommended_mild`` and
``recommended_hard``, run by ``make -C dv/model engine``) runs the four
paths of the fixed-point model with the recommended configuration and the
double-precision loop on the same captures of each path. Its slots cover
the alignment and accumulation clocks of section 6.3 (124,926 clocks at 24
basis functions). Its results after six refreshes are given in the table
below. Paths 0 and 2 at the mild point miss the 1 dB limit by 0.7 and
0.4 dB. The fixed-point loop of ``closed_loop_nmse`` settles at an in-loop
NMSE about 5 dB above the double-precision loop, which matches the cost of
the fractional-delay filter on the half-band images above.

+-------------+-------------+------------+-------------+------------+-------------+
| Point, path | ACLR before | ACLR after | Improvement | NMSE fixed | NMSE double |
+=============+=============+============+=============+============+=============+
| Mild, 0     | -47.3       | -73.2      | 25.9        | -64.21     | -65.87      |
+-------------+-------------+------------+-------------+------------+-------------+
| Mild, 1     | -46.6       | -69.1      | 22.5        | -61.68     | -62.17      |
+-------------+-------------+------------+-------------+------------+-------------+
| Mild, 2     | -45.8       | -69.9      | 24.1        | -61.79     | -63.17      |
+-------------+-------------+------------+-------------+------------+-------------+
| Mild, 3     | -44.5       | -67.7      | 23.2        | -59.26     | -59.16      |
+-------------+-------------+------------+-------------+------------+-------------+
| Hard, 0     | -33.2       | -60.1      | 26.9        | -52.08     | -52.42      |
+-------------+-------------+------------+-------------+------------+-------------+
| Hard, 1     | -31.7       | -56.5      | 24.7        | -49.16     | -49.06      |
+-------------+-------------+------------+-------------+------------+-------------+
| Hard, 2     | -30.5       | -56.7      | 26.2        | -48.96     | -48.86      |
+-------------+-------------+------------+-------------+------------+-------------+
| Hard, 3     | -29.2       | -57.8      | 28.6        | -49.18     | -49.22      |
+-------------+-------------+------------+-------------+------------+-------------+

The two operating points of each path are given in the table below, with
the ACLR of the ``engine_selftest`` closed loop. At the
hard point the linearized peaks come close to the saturation of the PA
models, which turns over at an input of about 1.2. Without the crest limit
and the 1 dB of gain back-off of section 6.9 the loop of paths 0 to 2
diverges there, in double precision as well.

+-----------------+--------------------------------------+----------+-----------------------------+----------------------------+
| Operating point | Stimulus                             | PA drive | ``GAIN_REF``                | ACLR without predistortion |
+=================+======================================+==========+=============================+============================+
| Mild            | 36 MHz band, RMS 8,000, no limit     | 1.0      | 0 (latched)                 | -47.3 to -44.5 dBc         |
+-----------------+--------------------------------------+----------+-----------------------------+----------------------------+
| Hard            | Same, crest-limited to 5 dB          | 2.6      | 1.122 times the latch value | -33.2 to -29.2 dBc         |
+-----------------+--------------------------------------+----------+-----------------------------+----------------------------+

3. Test list
============

The tests are listed in the table below. The reference column gives the
section of the interface specification or the design-review case each test
covers. Tests marked "linear" also run the specification-only reference.

+---------------------------------------+-------------------------------------------+------------------+--------+
| Test                                  | Checks                                    | Covers           | Seeds  |
+=======================================+===========================================+==================+========+
| ``reg_reset`` (linear)                | Reset value of every register after       | 3.1, 5.4, 5.5    | 1, 2   |
|                                       | ``rst_n``, again after every RW register  |                  |        |
|                                       | and ``PATH_CTRL.RESET`` were written. A   |                  |        |
|                                       | read and a write in the first clock after |                  |        |
|                                       | ``rst_n``                                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reg_access`` (linear)               | Every RW field with all-ones, zero and    | 5.1, 5.2, 5.3,   | 1      |
|                                       | random data, reserved bits and sign       | 5.5, 8           |        |
|                                       | extension. RO writes refused and          |                  |        |
|                                       | unchanged, WO reads 0, WW reads refused,  |                  |        |
|                                       | unmapped addresses beside every mapped    |                  |        |
|                                       | block refused both ways, low address bits |                  |        |
|                                       | ignored                                   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reg_counters`` (linear)             | ``UNDERFLOW_COUNT``: clear with no event  | 5.2, 7           | 1, 2   |
|                                       | reads 0, one gap counts 1, a clear in the |                  |        |
|                                       | clock of an event reads 1, an event one   |                  |        |
|                                       | clock before the clear reads 0. Every     |                  |        |
|                                       | counter clears on any write               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reg_irq`` (linear)                  | ``UNDERFLOW``, ``SWAP_DONE`` and          | 5.4, 7           | 1, 2   |
|                                       | ``CFR_SWITCH`` alone and together, flags  |                  |        |
|                                       | set with the enable off, clears one at a  |                  |        |
|                                       | time, a clear meeting an event in the     |                  |        |
|                                       | same clock keeps the flag                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reg_axi_random`` (linear)           | 800 reads and writes with random channel  | 5.1, 7           | 1, 2   |
|                                       | timing during traffic. A read sampled in  |                  |        |
|                                       | the clock of a write returns the old      |                  |        |
|                                       | value                                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``latency`` (linear)                  | Input-to-DAC latency of every sample on   | 3.2, 3.3, DR-4   | 1, 2   |
|                                       | all paths, with random gaps, a            |                  |        |
|                                       | 10,000-clock gap per path, two swaps and  |                  |        |
|                                       | a carrier commit. Constant, equal on all  |                  |        |
|                                       | paths, at most 128                        |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``flow`` (linear)                     | Random gaps and DAC backpressure with     | 3.2, DR-4        | 1, 2   |
|                                       | stalls. Every sample delivered in order,  |                  |        |
|                                       | ``SAMPLE_INDEX`` less ``UNDERFLOW_COUNT`` |                  |        |
|                                       | equals the samples accepted               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``swap`` (linear)                     | Three swaps per path with random terms,   | 4.4, 7, DR-7     | 1, 2   |
|                                       | tables and boundary rules, both lanes     |                  |        |
|                                       | bit-exact, ``SWAP_INDEX`` at the computed |                  |        |
|                                       | boundary. A request performed in a        |                  |        |
|                                       | boundary clock takes the next boundary    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``swap_write_block`` (linear)         | Second ``SWAP_REQ``, term and LUT writes  | 4.4, 7, DR-12    | 1, 2   |
|                                       | refused while armed and up to 15 clocks   |                  |        |
|                                       | after the swap beat, accepted from 17     |                  |        |
|                                       | clocks after it, ``DPD_LUT_STAGE`` always |                  |        |
|                                       | accepted                                  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``signed_readback``                   | Every signed field of sections 5.5 to 5.7 | 5.5, 5.6, 5.7,   | 1      |
|                                       | at its reset value and with negative and  | DR-30            |        |
|                                       | positive values, written or reached by    |                  |        |
|                                       | legal stimulus (``MIN_SLACK`` below 0,    |                  |        |
|                                       | ``LAST_NMSE`` of both signs, both vector  |                  |        |
|                                       | windows), read back sign-extended         |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``swap_req_held_merge``               | A second write of 1 to ``SWAP_REQ`` three | 6.2, 7, DR-31    | 1      |
|                                       | and four clocks after one that a capture  |                  |        |
|                                       | holds is accepted, and one swap follows   |                  |        |
|                                       | the handover. A second write while a swap |                  |        |
|                                       | is armed is refused                       |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reset_rstn`` (linear)               | ``rst_n`` in mid-traffic with a write     | 3.1, 5.1         | 1, 2   |
|                                       | holding its address and a read waiting    |                  |        |
|                                       | for ``rready``. Both dropped, a read, a   |                  |        |
|                                       | write and a sample on every path accepted |                  |        |
|                                       | in the first clock after it               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reset_path`` (linear)               | Path resets in mid-traffic, a read and a  | 3.1, 7           | 1, 2   |
|                                       | sample in the first clock after each. A   |                  |        |
|                                       | path reset cancels a pending commit and   |                  |        |
|                                       | keeps the active pulse bank               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reset_swap_armed`` (linear)         | A path reset keeps an armed swap, which   | 3.1, 4.4, 7,     | 1, 2   |
|                                       | takes the first boundary after it. A path | DR-6             |        |
|                                       | reset in the drain clears the drain and   |                  |        |
|                                       | keeps the bank                            |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reset_one_clock_commit``            | A ``rst_n`` of one clock 100 clocks after | 3.1, DR-34       | 1      |
|                                       | a carrier commit, and of two clocks in    |                  |        |
|                                       | the same state. The commit is cancelled,  |                  |        |
|                                       | registers read their reset values and an  |                  |        |
|                                       | access in the first clock after the reset |                  |        |
|                                       | is accepted, with no checker message      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reset_one_clock_states``            | A ``rst_n`` of one clock in a MONITOR     | 3.1, DR-34       | 1      |
|                                       | capture beside a solve and load of an     |                  |        |
|                                       | ADAPT path, with a swap armed and a path  |                  |        |
|                                       | reset running, and again in an engine     |                  |        |
|                                       | reset                                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reset_short_ctrl``                  | Path and engine resets of three clocks,   | 3.1              | 1      |
|                                       | the shortest that ``PATH_CTRL`` and       |                  |        |
|                                       | ``CTRL`` give, in mid-traffic, with an    |                  |        |
|                                       | access in the first clock after each      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``isolation`` (linear)                | Path 0 with a constant latency and exact  | 3.1, 3.2         | 1      |
|                                       | data while path 1 stalls, path 2 is reset |                  |        |
|                                       | and path 3 is reloaded, swapped and       |                  |        |
|                                       | committed                                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``obs`` (linear)                      | ``s_axis_obs_tready`` across engine       | 3.1, 3.4, 6.1    | 1      |
|                                       | resets, ``obs_path_sel`` 0 with every     |                  |        |
|                                       | path OFF, ``ENG_SLOT_INDEX`` restarted by |                  |        |
|                                       | the engine reset, every engine register   |                  |        |
|                                       | at its reset value, mode fields OFF       |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``cfr_commit_rules`` (linear)         | ``SWITCH_INDEX`` is the commit's          | 4.2, 7, DR-3     | 1      |
|                                       | ``SAMPLE_INDEX`` plus 512, second commit  |                  |        |
|                                       | and shadow writes refused while pending   |                  |        |
|                                       | and unchanged, null banks for no carrier, |                  |        |
|                                       | ``D <= 0`` and zero weight                |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``cfr_clip``                          | Full-scale burst on all paths exhausting  | 4.1, 5.4         | 1, 2   |
|                                       | the pulse pool. Stage 1 pulse and clip    |                  |        |
|                                       | counts equal an independent count from    |                  |        |
|                                       | the input. ``CFR_CLIP`` alone and set     |                  |        |
|                                       | again by clips after its clear            |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``cfr_counter_clear``                 | Each pulse and clip counter cleared in    | 5.2, 7           | 1, 2   |
|                                       | the middle of a burst, read when quiet    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``cfr_disable``                       | Carrier 1 disabled by a commit whose      | 4.2, 7           | 1, 2   |
|                                       | switch falls inside a burst of peaks.     |                  |        |
|                                       | Stage 1 counts equal the independent      |                  |        |
|                                       | count                                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``cfr_retune``                        | Retune of both carriers in 18 shadow      | 4.2, 7, DR-3     | 1, 2   |
|                                       | writes and one commit during traffic with |                  |        |
|                                       | peaks, ``SWITCH_INDEX``, refusals while   |                  |        |
|                                       | pending, a shadow write after the switch  |                  |        |
|                                       | used by the next commit only              |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``papr_evm_narrow``                   | Two 40 MHz carriers (256QAM, QPSK). PAPR  | Targets, DR-8    | 1      |
|                                       | at 0.01 % CCDF at most 7.5 dB, each       |                  |        |
|                                       | carrier's EVM within its budget, on all   |                  |        |
|                                       | four DAC outputs                          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``papr_evm_wide``                     | A 100 MHz 256QAM and a 40 MHz QPSK        | Targets, DR-8    | 1      |
|                                       | carrier, same limits                      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``hb_saturation`` (linear)            | Full-scale samples of alternating sign    | 4.3              | 1, 2   |
|                                       | with random phase flips on all paths.     |                  |        |
|                                       | Both DAC lanes against the interpolator   |                  |        |
|                                       | formula of section 4.3, computed in the   |                  |        |
|                                       | test, and lane 1 saturated at least 100   |                  |        |
|                                       | times high and 100 times low per path     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``irq_sources`` (linear)              | UNDERFLOW, SWAP_DONE and CFR_SWITCH of    | 5.4, 7           | 1      |
|                                       | every path alone, all twelve together,    |                  |        |
|                                       | IRQ_STATUS masked by IRQ_ENABLE, a clear  |                  |        |
|                                       | of flags that are not enabled             |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``boundary_armed`` (linear)           | Swap armed under a rule with no boundary, | 4.4, 5.5         | 1      |
|                                       | stays armed, then a new BOUNDARY_PERIOD   |                  |        |
|                                       | and BOUNDARY_OFFSET written while armed   |                  |        |
|                                       | are taken by the swap, on every path      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_regs`` (linear)                 | Every engine RW field with all-ones, zero | 5.2, 5.6, 5.7    | 1      |
|                                       | and random data inside its stated range,  |                  |        |
|                                       | RO registers and windows refuse writes,   |                  |        |
|                                       | windows read OKAY, counters clear,        |                  |        |
|                                       | coefficient store in OFF and in the       |                  |        |
|                                       | engine reset                              |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_refresh``                       | Four healthy paths in ADAPT, 32 basis     | Targets, 6.1     | 1      |
|                                       | functions, ``ENG_LAMBDA`` 64, default     |                  |        |
|                                       | slot. Every interval between consecutive  |                  |        |
|                                       | swaps of a path (``SWAP_INDEX``) at most  |                  |        |
|                                       | 737,280 clocks (2 ms), no miss, no fault  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_linearization``                 | Four paths in ADAPT on the GMP PAs at the | Targets, 6.9     | 1      |
|                                       | mild operating point, with the            |                  |        |
|                                       | recommended configuration of section 6.9  |                  |        |
|                                       | (24 basis functions). After six refreshes |                  |        |
|                                       | of each path, the ACLR of each PA output  |                  |        |
|                                       | improved by at least 15 dB over the       |                  |        |
|                                       | unpredistorted output, and the output     |                  |        |
|                                       | NMSE at most 1 dB above that of           |                  |        |
|                                       | ``HldEngineDouble`` run on the same       |                  |        |
|                                       | captures of the engine with the same      |                  |        |
|                                       | basis, mu and lambda                      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_linearization_hard``            | Same at the hard operating point:         | Targets, 6.9     | 1      |
|                                       | stimulus crest-limited to 5 dB, PA drive  |                  |        |
|                                       | 2.6, ``GAIN_REF`` 1.122 times the latch   |                  |        |
|                                       | value                                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_linearization_32``              | Same as ``eng_linearization`` with the    | Targets, 6.9     | 1      |
|                                       | 32-entry set of section 6.9               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_linearization_32_hard``         | Same as ``eng_linearization_hard`` with   | Targets, 6.9     | 1      |
|                                       | the 32-entry set of section 6.9           |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_delay_hold``                    | Path 0 in MONITOR, capture every second   | 6.3              | 1      |
|                                       | slot. ``ENG_DELAY`` set at the first      |                  |        |
|                                       | capture and held over four captures and   |                  |        |
|                                       | over a loop delay half a sample longer,   |                  |        |
|                                       | acquired again after 4 more samples of    |                  |        |
|                                       | cable delay, ``HELD`` cleared with ``DH`` |                  |        |
|                                       | kept by ``QUARANTINE_CLEAR`` and by       |                  |        |
|                                       | ``MODE`` OFF, both 0 in the engine reset  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_lstsq``                         | First solved candidate. The normal        | 6.4, 6.5         | 1, 2   |
|                                       | equations and ``cn`` read through the     |                  |        |
|                                       | windows, checked by ``check_lstsq.py``    |                  |        |
|                                       | against ``numpy.linalg.lstsq``, with      |                  |        |
|                                       | ``ENG_LAMBDA`` 0 and 200                  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_isolation``                     | Path 2 loses its feedback, saturates and  | 6.6, targets     | 1      |
|                                       | changes PA. Against a second run without  |                  |        |
|                                       | the faults, every DAC beat, swap and      |                  |        |
|                                       | capture instant of the other paths is     |                  |        |
|                                       | unchanged and none misses a deadline      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_swap``                     | Path 1 swap delayed by a boundary period  | 6.1, DR-13       | 1      |
|                                       | of 200,000 beats. Other paths bit-exact   |                  |        |
|                                       | against a run without the delay, the late |                  |        |
|                                       | completion counted as a miss, the next    |                  |        |
|                                       | release dropped                           |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_settle``                        | Switch transient inside ``ENG_SETTLE``    | 6.2              | 1      |
|                                       | with ``tvalid`` gaps: commits. Transient  |                  |        |
|                                       | longer than the settle count: worse NMSE  |                  |        |
|                                       | or faults                                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_feedback_faults``               | Feedback vanishing, saturating and a      | 6.2, 6.3, 6.7    | 1      |
|                                       | missing beat in mid-capture, correlation  |                  |        |
|                                       | below ``ENG_CORR_MIN``: outcomes 4, 5, 4, |                  |        |
|                                       | 6, then a commit                          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_swap_capture``                  | MONITOR path with a boundary every 400    | 6.2, 7           | 1      |
|                                       | beats. ``SWAP_REQ`` performed in slot     |                  |        |
|                                       | clocks 3 to 7 and from 2 before to 2      |                  |        |
|                                       | after the capture start. Capture start    |                  |        |
|                                       | and swap beat checked to the clock        |                  |        |
|                                       | against section 6.2: a request up to      |                  |        |
|                                       | clock 5 delays a capture behind its swap  |                  |        |
|                                       | beat, a later one is handed over 7 clocks |                  |        |
|                                       | after the last observed beat              |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_miss_overrun``                  | Negative slack (dropped, ``MIN_SLACK``    | 6.1, 6.7         | 1      |
|                                       | -1), a period of one slot (dropped        |                  |        |
|                                       | releases), a 2,000-clock slot (overrun)   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_rollback_quarantine``           | Ceiling at -128 dB: rollbacks. Lost       | 6.6, 6.7         | 1      |
|                                       | feedback: quarantine after three faults,  |                  |        |
|                                       | no jobs in quarantine, jobs again after   |                  |        |
|                                       | ``QUARANTINE_CLEAR``                      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_load_step``                     | Input raised by 4 dB after convergence.   | DR-1             | 1      |
|                                       | Commits follow, no quarantine             |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_low_bins``                      | Captures below bin 42: commits, no        | DR-2             | 1      |
|                                       | conversion fault                          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_mode_during_load``              | MODE OFF written in a solve slot. MODE    | 6.8, DR-5        | 1      |
|                                       | stays ADAPT until the swap took effect    |                  |        |
|                                       | and changes at a later slot boundary      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_swap_armed``              | Path reset while the engine swap waits    | 3.1, 7, DR-6     | 1      |
|                                       | for its boundary. The swap survives and   |                  |        |
|                                       | the job completes without a miss          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_boundary_period``               | Boundary moved five slots away in a       | 6.1, DR-7        | 1      |
|                                       | dispatch slot after its capture, so the   |                  |        |
|                                       | swap of a commit or of a rollback waits   |                  |        |
|                                       | past the deadline. Miss counted and       |                  |        |
|                                       | raised                                    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_gain_creep``                    | Seven refreshes with ``GAIN_REF`` fixed.  | 6.3, DR-9        | 1      |
|                                       | Linear gain of the PA output within 0.5   |                  |        |
|                                       | dB from the third refresh on              |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_bad_candidate``                 | Feedback saturates with a candidate       | 6.6, DR-10       | 1      |
|                                       | applied: saturation outcome, swap back,   |                  |        |
|                                       | quarantine with no swap armed             |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_low_then_full``                 | Low traffic for several refreshes, then   | DR-11            | 1      |
|                                       | full traffic: commits, no conversion      |                  |        |
|                                       | fault, no quarantine                      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_write_block``                   | Engine swap armed: term, LUT, SWAP_REQ    | 4.4, 6.8, DR-12  | 1      |
|                                       | and store writes refused, MODE stays      |                  |        |
|                                       | ADAPT, all accepted in OFF after the      |                  |        |
|                                       | drain                                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_mode_swap_edge``                | MODE changed from ADAPT to OFF or         | 6.1, 6.2, 6.8    | 1      |
|                                       | MONITOR, from OFF to ADAPT or MONITOR and |                  |        |
|                                       | to OFF with a job pending, while a swap   |                  |        |
|                                       | beat of the same or another path falls in |                  |        |
|                                       | the last clock of the slot before, in     |                  |        |
|                                       | clock 0 or in clock 1, or a SWAP_REQ is   |                  |        |
|                                       | performed in one of these clocks          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_mode_swap_held``                | OFF to ADAPT with a SWAP_REQ in the last  | 6.1, 6.2, 6.7,   | 1      |
|                                       | clock before the release slot or in its   | 6.8, 7           |        |
|                                       | clock 0, its beat held back by a stopped  |                  |        |
|                                       | boundary. A second path takes its beat in |                  |        |
|                                       | the release slot. MONITOR to OFF with a   |                  |        |
|                                       | SWAP_REQ in clock 5, 6 or 7 of a capture  |                  |        |
|                                       | that gets no observed beat and overruns:  |                  |        |
|                                       | a held request is handed over in clock 2, |                  |        |
|                                       | and a boundary beat in clock 1, 2 or 3 of |                  |        |
|                                       | that slot takes it only in clock 3. A     |                  |        |
|                                       | request of clock 0 and a held request     |                  |        |
|                                       | hold the change back until the slot after |                  |        |
|                                       | the swap beat, so no load meets an armed  |                  |        |
|                                       | software swap                             |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_mode_write_edge``               | ``SWAP_REQ`` in clock 0, 1 or 2 of the    | 6.2, 6.8, 7      | 1      |
|                                       | slot in which OFF or MONITOR changes to   |                  |        |
|                                       | ADAPT and ADAPT changes to MONITOR, and   |                  |        |
|                                       | an inactive bank and a coefficient store  |                  |        |
|                                       | write in the same clocks of a change to   |                  |        |
|                                       | ADAPT, with a boundary on every beat.     |                  |        |
|                                       | Response, slot of the change and          |                  |        |
|                                       | ``JOB_STATUS`` checked against section    |                  |        |
|                                       | 6.8 as well as the model: clock 0 is      |                  |        |
|                                       | judged by the old mode and a request then |                  |        |
|                                       | holds the change back one slot, clocks 1  |                  |        |
|                                       | and 2 by the new mode                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_mode_held_edge``                | MONITOR to ADAPT pending while a MONITOR  | 6.2, 6.8, 7      | 1      |
|                                       | capture holds a ``SWAP_REQ``. The capture |                  |        |
|                                       | ends by a feedback loss placed so that    |                  |        |
|                                       | the hand-over falls in the last two       |                  |        |
|                                       | clocks of the slot or in clock 0, 1 or 2  |                  |        |
|                                       | of the next, or it overruns. The swap     |                  |        |
|                                       | beat follows the hand-over by one clock,  |                  |        |
|                                       | the change comes at the first boundary    |                  |        |
|                                       | after it, and no swap is taken in ADAPT   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_window_read``                   | Last good window of the dispatched path   | 5.7, 6.6, 7      | 1      |
|                                       | read through eight dispatch slots, by the |                  |        |
|                                       | two-pass method of section 5.7 and pass   |                  |        |
|                                       | by pass. Every agreeing pair is the whole |                  |        |
|                                       | old or new vector of the model, every     |                  |        |
|                                       | word is of one of them, and at least one  |                  |        |
|                                       | single pass mixes both, which the method  |                  |        |
|                                       | would not return                          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_slot_len_write``                | ``ENG_SLOT_LEN`` written in the clock     | 6.1, 7           | 1      |
|                                       | before the last of a slot, in its last    |                  |        |
|                                       | clock and in clock 0 of the next.         |                  |        |
|                                       | ``ENG_SLOT_INDEX`` sampled 5 clocks on    |                  |        |
|                                       | both sides of the next four boundaries: a |                  |        |
|                                       | write in slot ``t`` sets ``t + 1``, a     |                  |        |
|                                       | write in clock 0 sets ``t + 2``           |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_short_slot``                    | A path in MONITOR released in slots of 64 | 6.1, 6.2, 6.7    | 1      |
|                                       | clocks: each job ends in clock 7 of the   |                  |        |
|                                       | next slot with the overrun outcome, and   |                  |        |
|                                       | the third quarantines the path at a fault |                  |        |
|                                       | limit of 3. Then ``ENG_SLOT_LEN`` written |                  |        |
|                                       | with 0, 1, 34, 63, 64 and 65, each after  |                  |        |
|                                       | slots of 100 clocks, in the last clock,   |                  |        |
|                                       | in clock 0 of the next slot or mid-slot.  |                  |        |
|                                       | ``ENG_SLOT_INDEX`` sampled in clock 3 and |                  |        |
|                                       | in the last clock of the six slots after  |                  |        |
|                                       | each write gives slots of                 |                  |        |
|                                       | ``max(ENG_SLOT_LEN, 64)`` clocks, and the |                  |        |
|                                       | register reads back the value written     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``cfr_commit_switch``                 | ``CFR_COMMIT``, ``CFR_THRESH1`` and       | 4.2, 3.1, 7      | 1      |
|                                       | ``CAR_WEIGHT`` written in the clock       |                  |        |
|                                       | before the switch clock of a pending      |                  |        |
|                                       | commit, in it and in the clock after:     |                  |        |
|                                       | SLVERR and nothing changed, then OKAY     |                  |        |
|                                       | with the new ``SWITCH_INDEX`` or value. A |                  |        |
|                                       | commit in a path reset is accepted,       |                  |        |
|                                       | leaves nothing pending and the active     |                  |        |
|                                       | bank in place, ``SWITCH_INDEX`` 512       |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_config_take``                   | Three ADAPT paths, one dispatch in every  | 5.6, 6.4, 6.5, 7 | 1      |
|                                       | slot. ``ENG_NUM_BASIS``, ``ENG_BASIS``,   |                  |        |
|                                       | ``ENG_TERM_CFG``, ``ENG_MU``,             |                  |        |
|                                       | ``ENG_LAMBDA``, ``ENG_NMSE_CEILING``,     |                  |        |
|                                       | ``ENG_CORR_MIN`` and ``ENG_SETTLE`` each  |                  |        |
|                                       | changed in clock 4, 5 or 6 of a dispatch  |                  |        |
|                                       | slot and back inside the solve of the job |                  |        |
|                                       | before. Solve window, status and every    |                  |        |
|                                       | DAC beat against the model, whose jobs    |                  |        |
|                                       | keep the values of clock 5 to their end   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_good_window_modes``             | Last good window of path 0 from ADAPT to  | 5.7, 6.8, 7      | 1      |
|                                       | MONITOR, OFF, an engine reset and ADAPT   |                  |        |
|                                       | again, with a coefficient store write in  |                  |        |
|                                       | MONITOR. 0 before the first load, the     |                  |        |
|                                       | committed candidate kept unchanged until  |                  |        |
|                                       | the new starting-vector load, then the    |                  |        |
|                                       | new store vector                          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_load_path_reset``               | Path reset beginning inside the engine    | 3.1, 6.1, 7      | 1      |
|                                       | load, ending inside it, and held over the |                  |        |
|                                       | whole load past the deadline. The load    |                  |        |
|                                       | completes, the swap takes the first beat  |                  |        |
|                                       | after the reset (``SWAP_INDEX``), the job |                  |        |
|                                       | commits, two misses for the late case     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_gain_ref_latch``                | ``GAIN_REF`` 0 at the capture start of    | 6.3, 7           | 1      |
|                                       | three ADAPT paths. A value written in     |                  |        |
|                                       | clock 4, 5 or 6 of the dispatch slot, 0   |                  |        |
|                                       | written in the clock before the latch     |                  |        |
|                                       | clock or in it, and a value written in    |                  |        |
|                                       | the clock after it. ``GAIN_REF`` sampled  |                  |        |
|                                       | in the clock after the latch and at the   |                  |        |
|                                       | end, ``LAST_NMSE``, solve window and DAC  |                  |        |
|                                       | beats against the model                   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_delay_clear``                   | Three MONITOR paths holding their delay   | 6.3, 7           | 1      |
|                                       | after a step of half a sample.            |                  |        |
|                                       | ``QUARANTINE_CLEAR`` in the clock before, |                  |        |
|                                       | in and after the held-delay decision      |                  |        |
|                                       | clock and the write clock of a capture.   |                  |        |
|                                       | ``ENG_DELAY`` sampled in the clock after  |                  |        |
|                                       | the write: a clear before the decision    |                  |        |
|                                       | acquires, one with or after the write     |                  |        |
|                                       | leaves ``DH`` and ``HELD`` 0, and the     |                  |        |
|                                       | next capture acquires                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_release_rule_write``            | MONITOR path with a period of two slots.  | 6.1, 7           | 1      |
|                                       | ``JOB_PHASE`` written in clock 2 and in   |                  |        |
|                                       | clock 3 of a slot, ``JOB_DEADLINE`` 1     |                  |        |
|                                       | written in clock 1 and in clock 2 of a    |                  |        |
|                                       | release slot. The slots whose job         |                  |        |
|                                       | completes and the single miss of the      |                  |        |
|                                       | release with negative slack checked       |                  |        |
|                                       | against section 5.6                       |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_period_zero``                   | Job periods of 0 with other paths in the  | 5.6, 6.1         | 1      |
|                                       | slots between. A MONITOR path with phase  |                  |        |
|                                       | 3, an ADAPT path with phase 5, a MONITOR  |                  |        |
|                                       | path with phase 0 from the engine reset,  |                  |        |
|                                       | and a period of 0 written to running      |                  |        |
|                                       | paths in clock 2 and in clock 3 of a      |                  |        |
|                                       | slot, one of them with a phase written    |                  |        |
|                                       | ahead. Early and late in every slot,      |                  |        |
|                                       | ``COMPLETE_COUNT``, ``MISS_COUNT``,       |                  |        |
|                                       | ``CAPTURE_INDEX`` and ``JOB_STATUS``      |                  |        |
|                                       | against the jobs of section 6.1, and the  |                  |        |
|                                       | slots in which ``obs_path_sel`` moves.    |                  |        |
|                                       | With slots of 64 clocks no release        |                  |        |
|                                       | follows in the 297 slots after phase 3.   |                  |        |
|                                       | Run on the behavioural and the            |                  |        |
|                                       | macro-model build                         |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``path_swap_beat_edge``               | Software swap on a path with a boundary   | 3.1, 4.4, 7      | 1      |
|                                       | every 100 beats. ``PATH_CTRL.RESET`` and  |                  |        |
|                                       | ``BOUNDARY_OFFSET`` written in the clock  |                  |        |
|                                       | before the swap beat, in it and after it: |                  |        |
|                                       | the beat of the write clock takes the     |                  |        |
|                                       | swap, the reset clears its drain, a swap  |                  |        |
|                                       | still armed takes the first boundary      |                  |        |
|                                       | after the reset or of the new rule        |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_capture_path_reset``            | MONITOR capture of a path whose reset     | 3.1, 6.2, 7      | 1      |
|                                       | begins before the first transmit clock,   |                  |        |
|                                       | inside the transmit window, after it, or  |                  |        |
|                                       | holds the path through the slot. Outcome, |                  |        |
|                                       | ``CAPTURE_INDEX`` and counters against    |                  |        |
|                                       | the model, capture-gap and overrun as the |                  |        |
|                                       | specification fixes them                  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_arm_clock``               | ADAPT path 0 whose starting-vector load   | 3.1, 4.4, 6.1    | 1      |
|                                       | ends in its solve slot, with an engine    |                  |        |
|                                       | reset beginning in the clock before the   |                  |        |
|                                       | arming clock of its swap, in it and in    |                  |        |
|                                       | the clock after it. Armed state, bank     |                  |        |
|                                       | select and ``DPD_TERM_CFG`` of the        |                  |        |
|                                       | inactive bank in the reset, the inactive  |                  |        |
|                                       | bank write and ``SWAP_REQ`` answer, the   |                  |        |
|                                       | swap beat of the armed or software swap,  |                  |        |
|                                       | ``JOB_STATUS`` and the counters against   |                  |        |
|                                       | section 3.1 and the model, and the DAC    |                  |        |
|                                       | beats of the loaded set                   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_no_signal``                     | Zero-valued traffic: no-signal outcomes,  | 6.2, DR-14       | 1      |
|                                       | no fault, commits when traffic returns    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_monitor``                       | All paths MONITOR with ``GAIN_REF`` at    | 6.2, 6.6, 6.8    | 1      |
|                                       | 0x8000: jobs complete, NMSE reported, no  |                  |        |
|                                       | bank swapped, each capture starting       |                  |        |
|                                       | ``ENG_SETTLE`` clocks after the switch    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_monitor_fault``                 | Path 0 changed to MONITOR with a          | 6.6, 6.8         | 1      |
|                                       | candidate applied, its MONITOR capture    |                  |        |
|                                       | loses the feedback: no swap, bank and     |                  |        |
|                                       | armed flag unchanged                      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_engine``                  | Engine reset beginning in settling,       | 3.1, 6.1, 6.2,   | 1      |
|                                       | capture, alignment and accumulation of an | 6.3              |        |
|                                       | ADAPT capture and in the first clock      |                  |        |
|                                       | after each of them ends, placed from its  |                  |        |
|                                       | capture end and the clocks of section     |                  |        |
|                                       | 6.3, in the solve and the load (placed by |                  |        |
|                                       | the solve busy bit, the conversion is not |                  |        |
|                                       | placed), with a swap armed and with a     |                  |        |
|                                       | software request held by a MONITOR        |                  |        |
|                                       | capture. Every row of the engine reset    |                  |        |
|                                       | table checked, a read and an observed     |                  |        |
|                                       | beat accepted in the first clock after    |                  |        |
|                                       | each reset, jobs resume                   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_solve_slot``              | Engine reset beginning in the conversion  | 3.1, 5.7, 6.1,   | 1      |
|                                       | and the load of a starting vector, in     | 6.5              |        |
|                                       | every clock in which its load can end,    |                  |        |
|                                       | after the load and in the last clock of   |                  |        |
|                                       | its slot, and in the solve, conversion    |                  |        |
|                                       | and load of a refresh, after it and in    |                  |        |
|                                       | the last clock of its slot. Placed by the |                  |        |
|                                       | committed outcome of the starting vector, |                  |        |
|                                       | the conversion fault of a starting vector |                  |        |
|                                       | that overflows in bin 63 alone and the    |                  |        |
|                                       | solve busy bit of the refresh. No         |                  |        |
|                                       | outcome, count or armed swap for the cut  |                  |        |
|                                       | job, bank and last good vector kept, the  |                  |        |
|                                       | same clocks measured again after the      |                  |        |
|                                       | resets                                    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_load_end``                | Engine reset cutting a new starting       | 3.1, 5.7, 6.6,   | 1      |
|                                       | vector in every clock around its load     | 6.7              |        |
|                                       | end. It shows the old vector up to the    |                  |        |
|                                       | earliest measured load end and the new    |                  |        |
|                                       | one after the latest, and changes once.   |                  |        |
|                                       | After each reset the last good window     |                  |        |
|                                       | shows the new vector only where the solve |                  |        |
|                                       | window shows it too. A conversion fault   |                  |        |
|                                       | followed by a reset stays counted with    |                  |        |
|                                       | its ``JOB_FAULT`` flag, and a reset       |                  |        |
|                                       | before the fault counts nothing. The      |                  |        |
|                                       | model is given the measured clocks of the |                  |        |
|                                       | load end and of the fault                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_load_end_windows``        | Each path in turn alone in ADAPT with     | 3.1, 5.7, 6.8    | 1      |
|                                       | period 1 and one basis function, a        |                  |        |
|                                       | 64-clock slot 0 and a 6,000-clock solve   |                  |        |
|                                       | slot. Two whole loads of a starting       |                  |        |
|                                       | vector bound its load end by              |                  |        |
|                                       | ``JOB_STATUS``, then engine resets begin  |                  |        |
|                                       | in every clock from 6 before to 6 after   |                  |        |
|                                       | that range, each writing the next vector. |                  |        |
|                                       | Read in the reset, the solve and last     |                  |        |
|                                       | good windows hold the same vector whole,  |                  |        |
|                                       | the old one up to the earliest load end   |                  |        |
|                                       | and the new one after the latest, and     |                  |        |
|                                       | they change once. Run on the behavioural  |                  |        |
|                                       | and the macro-model build                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_rstn``                    | ``rst_n`` in a capture, a read and a      | 3.1              | 1      |
|                                       | write in the first clock after it, engine |                  |        |
|                                       | registers at reset, no bank valid         |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_align_end``                     | Capture without fault ending in the last  | 6.3, 6.7         | 1      |
|                                       | clock that gives an outcome and in the    |                  |        |
|                                       | clock after it: MONITOR (alignment only)  |                  |        |
|                                       | and the first ADAPT capture, which also   |                  |        |
|                                       | accumulates and latches ``GAIN_REF``.     |                  |        |
|                                       | Outcome or overrun, ``JOB_FAULT`` in      |                  |        |
|                                       | clock 0, ``LAST_NMSE``, ``GAIN_REF``, no  |                  |        |
|                                       | swap armed, the next job                  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_loss_monitor``             | MONITOR capture ended by a capture gap    | 3.1, 6.1, 6.2,   | 1      |
|                                       | (DAC beat refused) or a missing observed  | 6.7              |        |
|                                       | beat in each of the last eight clocks of  |                  |        |
|                                       | its slot, a release in every slot, an     |                  |        |
|                                       | engine reset between cases. Outcome,      |                  |        |
|                                       | ``JOB_STATUS``, ``FAULT_COUNT``,          |                  |        |
|                                       | ``CAPTURE_INDEX``, ``JOB_FAULT`` raised   |                  |        |
|                                       | in step 1 or in clock 7 of the next slot, |                  |        |
|                                       | the release of that slot dropped with one |                  |        |
|                                       | miss when the checks drain past the       |                  |        |
|                                       | boundary, the next job committed. An      |                  |        |
|                                       | engine reset from clock 3 while the       |                  |        |
|                                       | checks drain abandons the job             |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_checks_monitor``           | As ``eng_late_loss_monitor`` for a        | 6.1, 6.2, 6.6,   | 1      |
|                                       | saturated first observed segment, with a  | 6.7, 6.8         |        |
|                                       | fault limit of one so that the fault      |                  |        |
|                                       | quarantines the path and with ``MODE``    |                  |        |
|                                       | OFF pending, which a job ended in clock 7 |                  |        |
|                                       | holds back one slot, and for a silent     |                  |        |
|                                       | first transmit segment (no signal, no     |                  |        |
|                                       | fault, consecutive count 0)               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_gap_adapt``                | ADAPT capture with a candidate applied    | 6.1, 6.2, 6.6,   | 1      |
|                                       | ended by a capture gap in each of the     | 6.7              |        |
|                                       | last eight clocks of its slot, a boundary |                  |        |
|                                       | on every beat. Outcome, counts,           |                  |        |
|                                       | ``CAPTURE_INDEX``, ``JOB_FAULT``, the     |                  |        |
|                                       | swap back taken in clock 1 after step 1   |                  |        |
|                                       | or in clock 8 after a job ended in clock  |                  |        |
|                                       | 7, and the next job, which judges the     |                  |        |
|                                       | good set and applies a new candidate      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_feedback_adapt``           | As ``eng_late_gap_adapt`` for a missing   | 6.1, 6.2, 6.6,   | 1      |
|                                       | observed beat                             | 6.7              |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_saturate_adapt``           | As ``eng_late_gap_adapt`` for a saturated | 6.1, 6.2, 6.6,   | 1      |
|                                       | first observed segment                    | 6.7              |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_silent_adapt``             | As ``eng_late_gap_adapt`` for a silent    | 6.2, 6.6, 6.7    | 1      |
|                                       | first transmit segment: no-signal         |                  |        |
|                                       | outcome, no fault, no swap, the candidate |                  |        |
|                                       | stays applied for the next case           |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_overrun_keeps_good``            | ADAPT capture judging an applied          | 5.7, 6.6, 6.7    | 1, 2   |
|                                       | candidate in a slot cut between its       |                  |        |
|                                       | alignment end and its accumulation end,   |                  |        |
|                                       | at 1, 5 and 8 basis functions. Overrun    |                  |        |
|                                       | outcome, no swap back, and the last good  |                  |        |
|                                       | window reads the candidate taken from the |                  |        |
|                                       | solve window                              |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_late_end``                | ADAPT capture judging an applied          | 3.1, 6.1, 6.2    | 1      |
|                                       | candidate, ended by a capture gap in      |                  |        |
|                                       | clock L-3, so that its job ends in clock  |                  |        |
|                                       | 7 of the next slot with the swap back. An |                  |        |
|                                       | engine reset from clock 7 abandons the    |                  |        |
|                                       | job: ``JOB_STATUS`` 0, no fault, no       |                  |        |
|                                       | completion, no swap armed, and the        |                  |        |
|                                       | candidate still applied 400 clocks later. |                  |        |
|                                       | A reset from clock 8 finds the fault      |                  |        |
|                                       | counted and the swap back armed, which    |                  |        |
|                                       | takes effect in the reset                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_late_swap``               | ADAPT path with an unjudged candidate     | 3.1, 6.2, 6.6    | 1      |
|                                       | applied, whose next capture loses a beat  |                  |        |
|                                       | in clock L-3 and ends its job in clock 7  |                  |        |
|                                       | of the next slot with a feedback-loss     |                  |        |
|                                       | fault. A reset-free pass measures the     |                  |        |
|                                       | clock of the swap back. Engine resets     |                  |        |
|                                       | from clocks 6 and 7 abandon the job: no   |                  |        |
|                                       | swap armed at the next boundary beat,     |                  |        |
|                                       | candidate bank kept, job registers at     |                  |        |
|                                       | their reset values and no count. A reset  |                  |        |
|                                       | from clock 8 keeps the armed swap back,   |                  |        |
|                                       | which takes the beat inside the reset     |                  |        |
|                                       | with no completion counted                |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_random``                        | Four paths in ADAPT with carriers, one    | 6, 7             | 1 to 8 |
|                                       | release per slot, random basis count,     |                  |        |
|                                       | level, period, phases and deadlines. On   |                  |        |
|                                       | one to three paths: feedback vanishing    |                  |        |
|                                       | and saturating in mid-capture, a carrier  |                  |        |
|                                       | disabled with pulses in flight, a path    |                  |        |
|                                       | reset, a change to MONITOR, a swap        |                  |        |
|                                       | request and DAC backpressure. An engine   |                  |        |
|                                       | reset after the work of a slot in         |                  |        |
|                                       | between. Every path against the model,    |                  |        |
|                                       | every other path bit for bit and swap for |                  |        |
|                                       | swap against a run with the engine reset  |                  |        |
|                                       | alone                                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_work_slot_every_n``             | One job of path 0 per basis count in      | 6.3, 6.7         | 1      |
|                                       | slots of the engine tests' length for     |                  |        |
|                                       | that count, in ADAPT with the starting    |                  |        |
|                                       | vector loaded first. The capture of slot  |                  |        |
|                                       | 3 ends within the bound that sized the    |                  |        |
|                                       | slot, its accumulation ends in the slot,  |                  |        |
|                                       | and the job commits without a fault or a  |                  |        |
|                                       | miss. The two slots without work last     |                  |        |
|                                       | 1,000 clocks. The count 0 runs one        |                  |        |
|                                       | MONITOR job, because in ADAPT its         |                  |        |
|                                       | starting set enables no term. The counts  |                  |        |
|                                       | run are 0 to 9, 15, 16, 23, 24, 31 and    |                  |        |
|                                       | 32, because all 33 would take several     |                  |        |
|                                       | times the run time of the others          |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_silent_path``                   | Path 3 fed with zero samples,             | 6.2, 6.6         | 1      |
|                                       | ``ENG_OBS_OFFSET`` and ``ENG_SETTLE`` 0,  |                  |        |
|                                       | a fault limit of 2 and a period of one    |                  |        |
|                                       | slot, so the first transmit and observed  |                  |        |
|                                       | segments end in the same clock. Eight     |                  |        |
|                                       | slots in MONITOR, then ten in ADAPT after |                  |        |
|                                       | the starting vector. Every capture ends   |                  |        |
|                                       | with the no-signal outcome, with no       |                  |        |
|                                       | fault, no consecutive fault and no        |                  |        |
|                                       | quarantine                                |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_silent_path_healthy``           | Two silent paths, one in MONITOR and one  | 6.1, 6.2, 6.6    | 1      |
|                                       | in ADAPT, beside two healthy paths in     |                  |        |
|                                       | ADAPT, one release per slot. The silent   |                  |        |
|                                       | captures run with ``ENG_OBS_OFFSET`` 0    |                  |        |
|                                       | and settle past the cable delay.          |                  |        |
|                                       | No-signal outcomes without a fault on the |                  |        |
|                                       | silent paths, and at least four commits   |                  |        |
|                                       | with no fault and no miss on the healthy  |                  |        |
|                                       | ones                                      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_silent_same_clock``             | Path 0 in MONITOR with traffic and        | 6.2              | 1      |
|                                       | ``ENG_OBS_OFFSET`` 0. A first observed    |                  |        |
|                                       | segment that saturates or carries no      |                  |        |
|                                       | power, or an observed beat missing, ends  |                  |        |
|                                       | in the clock of a transmit segment below  |                  |        |
|                                       | ``ENG_TX_POWER_MIN`` 0xFFFF, and the      |                  |        |
|                                       | outcome is no signal. With the reset      |                  |        |
|                                       | value of ``ENG_TX_POWER_MIN`` the same    |                  |        |
|                                       | segments and beat end with the saturation |                  |        |
|                                       | and feedback-loss faults                  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_silent_slot_end``               | Two silent paths, one in ADAPT and one in | 6.2, 6.7         | 1      |
|                                       | MONITOR, in slots of 264 clocks, so every |                  |        |
|                                       | first segment ends in clock ``L - 3`` and |                  |        |
|                                       | the job ends in clock 7 of the next slot. |                  |        |
|                                       | No-signal outcome, no fault, and at least |                  |        |
|                                       | ten jobs each in 40 slots                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_vector_window``           | Path 1 converts its starting vector, then | 5.6, 5.7, 6.8    | 1      |
|                                       | path 0 enters ADAPT and its               |                  |        |
|                                       | starting-vector job is dispatched in slot |                  |        |
|                                       | ``t``. Through slot ``t`` from clock 140  |                  |        |
|                                       | the solve window reads the vector of path |                  |        |
|                                       | 1 and ``ENG_STATUS[7:6]`` names path 1.   |                  |        |
|                                       | In slot ``t + 1`` every word is of one of |                  |        |
|                                       | the two vectors, and afterwards the solve |                  |        |
|                                       | window and the last good window of path 0 |                  |        |
|                                       | read its starting vector                  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_vector_reset``            | As ``eng_start_vector_window`` with an    | 3.1, 5.7         | 1      |
|                                       | engine reset in clock 2,000 of slot ``t`` |                  |        |
|                                       | that also sets both paths to OFF. The     |                  |        |
|                                       | solve window keeps the vector of path 1   |                  |        |
|                                       | through the three slots after the reset   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_pair_64``,                | Paths 1 and 2 enter ADAPT together with   | 5.6, 5.7, 6.1,   | 1      |
| ``eng_start_pair_96``,                | their own starting vectors, periods of    | 6.8              |        |
| ``eng_start_pair_128``                | three slots and phases 1 and 2, with      |                  |        |
|                                       | slots 0 and 1 of 64, 96 or 128 clocks.    |                  |        |
|                                       | The job of path 1 converts in slot 2, in  |                  |        |
|                                       | which the job of path 2 is dispatched.    |                  |        |
|                                       | Both last good windows read their own     |                  |        |
|                                       | starting vectors, and path 1 commits its  |                  |        |
|                                       | first candidate without a fault, its      |                  |        |
|                                       | tables compared at the DAC with the model |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_solve_at_slot_end``             | A refresh of path 0 at 32 basis functions | 5.6, 5.7, 6.1,   | 1      |
|                                       | solves in a slot that is cut to the work  | 6.7              |        |
|                                       | of a 1-basis job of path 1, which solves  |                  |        |
|                                       | in the next slot. A first run with a long |                  |        |
|                                       | slot measures the solve busy stretches in |                  |        |
|                                       | ``ENG_STATUS``. The stretch of path 0 is  |                  |        |
|                                       | then placed to end 10 to 40 clocks before |                  |        |
|                                       | the boundary, and 100 to 200 clocks       |                  |        |
|                                       | before it as a control. Read while path 1 |                  |        |
|                                       | solves, every word of the solve window    |                  |        |
|                                       | equals the model's vector of path 0. Both |                  |        |
|                                       | jobs commit, and no path faults or        |                  |        |
|                                       | changes its last good window              |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_fault_small_0`` to        | Path q (period 3, phase 1) enters ADAPT   | 5.6, 5.7, 6.5,   | 1      |
| ``eng_start_fault_small_3``           | in slot 0 at two basis functions with     | 6.7, 7           |        |
|                                       | entry 0 of its starting vector at 2^23 -  |                  |        |
|                                       | 1, so its conversion faults. The solve    |                  |        |
|                                       | window is read back to back through the   |                  |        |
|                                       | solve slots of its jobs. Each fault gives |                  |        |
|                                       | outcome 8, one more ``FAULT_COUNT`` and   |                  |        |
|                                       | ``ENG_STATUS[7:6]`` = q. The window then  |                  |        |
|                                       | holds the starting vector, and the last   |                  |        |
|                                       | good window reads 0 until a legal vector  |                  |        |
|                                       | loads                                     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_fault_keep``              | A faulting starting vector is copied over | 5.7, 6.8, 7      | 1      |
|                                       | the candidate that the solve window       |                  |        |
|                                       | shows, after the path left ADAPT and came |                  |        |
|                                       | back. Each word read is of the candidate  |                  |        |
|                                       | or of the starting vector, and after the  |                  |        |
|                                       | job of the starting vector                |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_fault_bin1``,             | As ``eng_start_fault_small_0``, with the  | 5.7, 6.5         | 1      |
| ``eng_start_fault_last``              | first overflowing table entry in bin 1 of |                  |        |
|                                       | term 0, or in bin 63 of term 7 alone      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_fault_reset``,            | Engine resets swept over every clock of   | 3.1, 5.7, 7      | 1      |
| ``eng_start_fault_reset_32``          | the solve slot up to the measured         |                  |        |
|                                       | conversion fault, and after a whole fault |                  |        |
|                                       | and a whole load, at 2 and 32 basis       |                  |        |
|                                       | functions. Before the fault the window    |                  |        |
|                                       | keeps the old vector whole and no fault   |                  |        |
|                                       | is counted, after it the window holds the |                  |        |
|                                       | starting vector and the fault is counted  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_fault_window_32``,        | Paths r and q (0 and 1, then 3 and 2) in  | 5.6, 5.7, 6.5, 7 | 1      |
| ``eng_start_fault_window_32_reverse`` | ADAPT at 32 basis functions, periods of 8 |                  |        |
|                                       | and phases 1 and 3, slots 0, 1 and 3 of   |                  |        |
|                                       | 200 clocks and slots 2 and 4 of 60,000.   |                  |        |
|                                       | Entry 0 of the starting vector of q is    |                  |        |
|                                       | 2^23 - 1. From clock 30 of slot 4,        |                  |        |
|                                       | entries 31 down to 16 of the solve window |                  |        |
|                                       | are read back to back, and every word is  |                  |        |
|                                       | of the vector of r or of q. q ends with   |                  |        |
|                                       | outcome 8, and the window then holds its  |                  |        |
|                                       | vector. Run on the behavioural and the    |                  |        |
|                                       | macro-model build                         |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_window_copy_32``          | As ``eng_start_fault_window_32`` with a   | 5.7, 7           | 1      |
|                                       | starting vector of q that converts. All   |                  |        |
|                                       | 64 words are read in passes across the    |                  |        |
|                                       | copy and the conversion, every word is of |                  |        |
|                                       | either vector, and every word read after  |                  |        |
|                                       | ``JOB_STATUS`` shows the committed        |                  |        |
|                                       | outcome is of q                           |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_save``                    | Engine resets after the end of a refresh  | 3.1, 5.7, 6.6, 7 | 1      |
|                                       | of path 0 while its solved vector is      |                  |        |
|                                       | stored, with the candidate before it      |                  |        |
|                                       | rolled back, so the new one goes into the |                  |        |
|                                       | set slot that the solve window shows.     |                  |        |
|                                       | Resets 1 to 200 clocks after the end of   |                  |        |
|                                       | the solve busy bit at 4 basis functions   |                  |        |
|                                       | and 20 to 80 at 32, one held 400 clocks   |                  |        |
|                                       | with window reads, one in the solve, one  |                  |        |
|                                       | on path 3 and one with the candidate      |                  |        |
|                                       | accepted. Two agreeing passes return the  |                  |        |
|                                       | new vector whole (the old one for the     |                  |        |
|                                       | reset in the solve), and every word read  |                  |        |
|                                       | is of one of them                         |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_start_fault_random``            | Random starting vectors, faulting at a    | 5.6, 5.7, 6.5,   | 1, 2,  |
|                                       | chosen table entry or converting, at 1 to | 6.7, 6.8         | 28,    |
|                                       | 32 basis functions on 1 to 4 paths, in    |                  | 50, 53 |
|                                       | solve slots down to 64 clocks, with MODE  |                  |        |
|                                       | changes, coefficient store rewrites       |                  |        |
|                                       | outside ADAPT, engine resets in a copy    |                  |        |
|                                       | and solve window reads back to back or    |                  |        |
|                                       | sparse. Each defined word read is of the  |                  |        |
|                                       | old or the new vector, each outcome is    |                  |        |
|                                       | the model's in slots that cover the work  |                  |        |
|                                       | of a dispatch slot and a conversion fault |                  |        |
|                                       | or an overrun otherwise, and each ended   |                  |        |
|                                       | conversion leaves its vector in the       |                  |        |
|                                       | window                                    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_window_random``           | Random engine resets on one random path   | 3.1, 5.7, 6.5,   | 1 to 5 |
|                                       | at 1 to 4 basis functions, each round     | 6.6, 6.8         |        |
|                                       | with a new starting vector that converts  |                  |        |
|                                       | or faults, written word by word in the    |                  |        |
|                                       | reset. Resets near the load end or the    |                  |        |
|                                       | fault measured on path 0, in the copy,    |                  |        |
|                                       | anywhere in the solve slot, before and    |                  |        |
|                                       | after it, in a refresh and near the       |                  |        |
|                                       | alignment end of the capture that judges  |                  |        |
|                                       | it, held from a few clocks to past the    |                  |        |
|                                       | window reads. After each reset            |                  |        |
|                                       | ``JOB_STATUS`` reads 0, each window shows |                  |        |
|                                       | one whole vector that it held, the last   |                  |        |
|                                       | good window moves only with the solve     |                  |        |
|                                       | window, and an outcome polled before the  |                  |        |
|                                       | reset stays                               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_fault_count_modes``             | Path 0 with a starting vector whose       | 5.6, 6.1, 6.6,   | 1      |
|                                       | conversion faults. Two faults, OFF and    | 6.8              |        |
|                                       | back, a third, MONITOR and back, a        |                  |        |
|                                       | fourth: ``JOB_STATUS`` counts 1 to 4      |                  |        |
|                                       | across the changes and the quarantine     |                  |        |
|                                       | with its ``QUARANTINE`` flag comes at the |                  |        |
|                                       | fourth. The quarantined path runs no job  |                  |        |
|                                       | through OFF, MONITOR and ADAPT until      |                  |        |
|                                       | ``QUARANTINE_CLEAR``, then loads a legal  |                  |        |
|                                       | starting vector                           |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_fault_limit_zero``              | Path 2 with ``ENG_FAULT_LIMIT`` 0 and a   | 5.6, 6.6         | 1      |
|                                       | starting vector whose conversion faults.  |                  |        |
|                                       | Six faults in a row count 1 to 6 in       |                  |        |
|                                       | ``JOB_STATUS`` with ``JOB_FAULT`` and no  |                  |        |
|                                       | quarantine                                |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_regs_read_all``                 | Every word of the engine register pages   | 5.1, 5.2, 5.6    | 1      |
|                                       | 0x0100 to 0x02FF read after ``rst_n``     |                  |        |
|                                       | against its reset value, then after two   |                  |        |
|                                       | passes that write every RW field with     |                  |        |
|                                       | each bit at both values, the reserved     |                  |        |
|                                       | bits set and the signed fields negative.  |                  |        |
|                                       | Signed fields read back sign-extended, RO |                  |        |
|                                       | and unmapped words refuse the write,      |                  |        |
|                                       | unmapped words read with SLVERR, and      |                  |        |
|                                       | ``ENG_SLOT_INDEX`` follows short slots    |                  |        |
|                                       | from an engine reset                      |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_judge``                   | Path 0 in ADAPT with a candidate applied  | 3.1, 5.7, 6.3,   | 1      |
|                                       | that the capture of its next job judges   | 6.6              |        |
|                                       | good. A pass without a reset dates the    |                  |        |
|                                       | judgement at its alignment end, from      |                  |        |
|                                       | ``CAPTURE_INDEX`` against                 |                  |        |
|                                       | ``SAMPLE_INDEX`` and the clocks of        |                  |        |
|                                       | section 6.3, and polls ``LAST_NMSE``      |                  |        |
|                                       | around it. Engine resets then begin in    |                  |        |
|                                       | every clock from two before to two after  |                  |        |
|                                       | the judgement and the ``LAST_NMSE``       |                  |        |
|                                       | change, and 1,000 clocks either side. Two |                  |        |
|                                       | agreeing passes after each reset read the |                  |        |
|                                       | old vector whole for a reset up to the    |                  |        |
|                                       | judgement clock and the candidate whole   |                  |        |
|                                       | after it, and the solve window keeps the  |                  |        |
|                                       | candidate                                 |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_late_loss``               | ADAPT path 0 whose capture judging a      | 3.1, 6.1, 6.2,   | 1      |
|                                       | candidate loses one observed beat in      | 6.6              |        |
|                                       | clock L - 4, so its feedback-loss fault   |                  |        |
|                                       | ends the job in clock 7 of the next slot. |                  |        |
|                                       | An engine reset beginning in clock 8      |                  |        |
|                                       | keeps the fault count, ``JOB_FAULT`` and  |                  |        |
|                                       | the swap back armed in clock 7, which     |                  |        |
|                                       | takes the first beat of the reset. One    |                  |        |
|                                       | beginning in clock 7 abandons the job     |                  |        |
|                                       | with its fault and its swap back, and the |                  |        |
|                                       | bank stays on the candidate               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_swap_beat``               | Starting vector of path 0 with a deadline | 3.1, 6.1         | 1      |
|                                       | of two slots and a period of three, its   |                  |        |
|                                       | swap held by ``BOUNDARY_PERIOD`` to a     |                  |        |
|                                       | beat in clock 1 or 2 of slot 3, where the |                  |        |
|                                       | path releases again. Engine reset         |                  |        |
|                                       | beginning in clock 2, 3 or 4 of slot 3.   |                  |        |
|                                       | ``MISS_COUNT``, ``COMPLETE_COUNT``,       |                  |        |
|                                       | ``FAULT_COUNT`` and ``DEADLINE_MISS``     |                  |        |
|                                       | count the late completion and the dropped |                  |        |
|                                       | release exactly when they come before the |                  |        |
|                                       | first clock of the reset                  |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``swap_write_edge`` (linear)          | Path 1 flowing in every clock. One        | 4.4, 5.5, 7      | 1, 2   |
|                                       | ``DPD_TERM_CFG`` or ``DPD_LUT`` write per |                  |        |
|                                       | software swap, performed three clocks     |                  |        |
|                                       | before and after the ``SWAP_REQ``, in     |                  |        |
|                                       | each clock from two before to two after   |                  |        |
|                                       | the swap beat, and in each clock from two |                  |        |
|                                       | before to two after the 16th advance      |                  |        |
|                                       | after it. The answer against section 4.4, |                  |        |
|                                       | the term read back after both swaps,      |                  |        |
|                                       | ``SWAP_INDEX``, and lane 0 of every beat  |                  |        |
|                                       | against the table that the specification  |                  |        |
|                                       | puts on air                               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``swap_drain_stall`` (linear)         | Path 3 with its DAC held not ready inside | 3.2, 4.4, 7      | 1, 2   |
|                                       | the drain, around its 16th advance,       |                  |        |
|                                       | around the swap beat and in every other   |                  |        |
|                                       | clock. The advances, the DAC handshakes,  |                  |        |
|                                       | the swap beat and the 16th advance are    |                  |        |
|                                       | computed from section 3.2. A term write   |                  |        |
|                                       | in each clock from two before to two      |                  |        |
|                                       | after the 16th advance, its answer, the   |                  |        |
|                                       | term read back and ``SWAP_INDEX``. A path |                  |        |
|                                       | reset in a stalled drain: a write before  |                  |        |
|                                       | it refused, one in the reset accepted     |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``reset_backpressure`` (linear)       | Path 2 with both slices full behind a DAC | 3.1, 3.2, 4.4    | 1, 2   |
|                                       | held not ready. Path resets with          |                  |        |
|                                       | ``tready`` of the DAC returning in the    |                  |        |
|                                       | clock before, in and after the first      |                  |        |
|                                       | clock of the reset, and from two clocks   |                  |        |
|                                       | before to two after its release. No       |                  |        |
|                                       | transfer in the reset, a sample taken in  |                  |        |
|                                       | the first clock after it and              |                  |        |
|                                       | ``SAMPLE_INDEX`` 1 in the second. Between |                  |        |
|                                       | resets every beat is a sample accepted    |                  |        |
|                                       | since the last reset, in order, 122       |                  |        |
|                                       | clocks later. A swap armed across a reset |                  |        |
|                                       | waits, with the DAC not ready, for the    |                  |        |
|                                       | 200th advance after it                    |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_handover_write``                | Path 0 in MONITOR with a ``SWAP_REQ``     | 3.1, 4.4, 6.2, 7 | 1      |
|                                       | held by each capture and handed over in   |                  |        |
|                                       | clock h = e + 7. A term write, a          |                  |        |
|                                       | ``DPD_LUT`` write or the first clock of a |                  |        |
|                                       | path reset in each clock from h - 2 to h  |                  |        |
|                                       | + 3. Writes accepted up to h and refused  |                  |        |
|                                       | from h + 1, the term read back, the swap  |                  |        |
|                                       | beat and bank, and lane 0 of every beat   |                  |        |
|                                       | against the table put on air. A swap      |                  |        |
|                                       | handed over before or in a reset takes    |                  |        |
|                                       | the 30th advance after it. Every MONITOR  |                  |        |
|                                       | job commits                               |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_mode_bank_write``               | Path 0 entering ADAPT from OFF and        | 4.4, 6.8, 7      | 1      |
|                                       | leaving it to OFF and to MONITOR, with a  |                  |        |
|                                       | term or ``DPD_LUT`` write in clock 0, 1   |                  |        |
|                                       | or 2 of the slot of the change. The       |                  |        |
|                                       | answer by the old mode in clock 0 and by  |                  |        |
|                                       | the new one from clock 1, and the term    |                  |        |
|                                       | read back. An entering path returns to    |                  |        |
|                                       | OFF before any job and a leaving one      |                  |        |
|                                       | after its starting vector, and a software |                  |        |
|                                       | swap then puts the written bank on air.   |                  |        |
|                                       | Lane 0 of every beat against the written  |                  |        |
|                                       | banks and the starting vectors            |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+
| ``eng_arm_path_reset``                | ADAPT path 0 whose starting-vector swap   | 3.1, 4.4, 6.1, 7 | 1      |
|                                       | is armed in clock a, clock 0 of slot 2,   |                  |        |
|                                       | with a path reset beginning in each clock |                  |        |
|                                       | from a - 2 to a + 2 or ending in each of  |                  |        |
|                                       | them. The swap stays armed through the    |                  |        |
|                                       | reset with the loaded terms in the armed  |                  |        |
|                                       | bank, takes the 37th advance after the    |                  |        |
|                                       | reset (``SWAP_INDEX``), and the job       |                  |        |
|                                       | commits and completes without a miss.     |                  |        |
|                                       | Lane 0 of every beat against the starting |                  |        |
|                                       | vectors                                   |                  |        |
+---------------------------------------+-------------------------------------------+------------------+--------+

Every test also compares all four paths with the model in every clock, as
section 1 describes. In every engine test the harness compares
``obs_path_sel`` with the engine reference in every clock, so it may change
only in clock 6 of a slot or to 0 in an engine reset, and compares every
read of ``ENG_SLOT_INDEX`` with the reference's slot count. The crest factor tests drive 60,000 samples of the
case, one per clock with the DAC always ready and the predistortion bank
not valid, and pass the DAC record to ``metrics.py``.

4. Cover points
===============

The cover points of the plan are listed in the table below, with the test
meant to reach each. Where a point can be seen in the RTL it is written as a
cover property of a bound checker, counted only in the coverage run of
section 4.1 and named as module and property. The harness counts every
point in every run as well, under the names printed by ``--all``. Two points
are counted by the harness alone: the input gap is a property of the
stimulus, and the job state that makes an ``rst_n`` "mid-job" is cleared by
the reset itself. ``--all`` prints the harness counts after the last test
and adds a ``coverage`` result, which fails when any of them was not
reached.

+------------------------------------+------------------------------------------------------+------------------------+
| Cover point                        | Property or count                                    | Test                   |
+====================================+======================================================+========================+
| Write address before data, data    | ``hld_regs_chk.c_write_address_first``,              | ``reg_axi_random``     |
| before address, both together      | ``hld_regs_chk.c_write_data_first``,                 |                        |
|                                    | ``hld_regs_chk.c_write_together``                    |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Write performed with a read in     | ``hld_regs_chk.c_write_in_read``                     | ``reg_axi_random``     |
| progress                           |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Read sampled in the clock of a     | ``hld_regs_chk.c_read_at_write``                     | ``reg_axi_random``     |
| write                              |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| ``bvalid`` or ``rvalid`` held with | ``hld_regs_chk.c_bvalid_held``,                      | ``reg_axi_random``,    |
| its ready low                      | ``hld_regs_chk.c_rvalid_held``                       | ``reset_rstn``         |
+------------------------------------+------------------------------------------------------+------------------------+
| Access in the first clock after    | ``hld_regs_chk.c_access_after_rst_n``                | ``reg_reset``,         |
| ``rst_n``                          |                                                      | ``reset_rstn``         |
+------------------------------------+------------------------------------------------------+------------------------+
| Access in the first clock after a  | ``hld_regs_chk.c_access_after_path_reset``           | ``reset_path``         |
| path reset                         |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Input slice full, DAC valid held   | ``hld_tx_path_chk.c_input_slice_full``,              | ``flow``               |
| with ``tready`` low                | ``hld_tx_path_chk.c_dac_valid_held``                 |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Lane 1 at full scale               | ``hld_tx_path_chk.c_lane1_full_scale``               | ``flow``,              |
|                                    |                                                      | ``reg_axi_random``     |
+------------------------------------+------------------------------------------------------+------------------------+
| Input gap over 10,000 clocks       | ``input gap over 10,000 clocks``                     | ``latency``            |
+------------------------------------+------------------------------------------------------+------------------------+
| Underflow in the clock of its      | ``hld_path_regs_chk.c_underflow_at_clear``           | ``reg_counters``       |
| counter clear                      |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Interrupt flag clear meeting its   | ``hld_regs_chk.c_irq_clear_meets_event``             | ``reg_irq``            |
| event                              |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| ``SWAP_REQ`` performed in a        | ``hld_dpd_chk.c_swap_req_at_boundary``               | ``swap``               |
| boundary clock                     |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Inactive bank write refused while  | ``hld_path_regs_chk.c_bank_write_refused_armed``,    | ``swap_write_block``   |
| armed and in the drain             | ``hld_path_regs_chk.c_bank_write_refused_drain``     |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Path reset with a swap armed, in   | ``hld_path_regs_chk.c_reset_swap_armed``,            | ``reset_swap_armed``,  |
| the drain, with a commit pending   | ``hld_path_regs_chk.c_reset_in_drain``,              | ``reset_path``         |
|                                    | ``hld_path_regs_chk.c_reset_commit_pending``         |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Stage 1 and stage 2 pool exhausted | ``hld_regs_chk.c_stage1_pool_exhausted``,            | ``cfr_clip``           |
|                                    | ``hld_regs_chk.c_stage2_pool_exhausted``             |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Carrier switch inside a burst of   | ``hld_cfr_chk.c_switch_in_burst``                    | ``cfr_disable``        |
| peaks                              |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Null bank with no carrier, with    | ``hld_builder_chk.c_null_no_carrier``,               | ``cfr_commit_rules``   |
| ``D <= 0`` and with zero weight    | ``hld_builder_chk.c_null_denominator``,              |                        |
|                                    | ``hld_builder_chk.c_null_zero_weight``               |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| ``SWAP_REQ`` within one clock of a | ``hld_engine_chk.c_swap_req_at_capture_start``       | ``eng_swap_capture``   |
| capture start                      |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Access in the first clock after an | ``hld_regs_chk.c_access_after_engine_reset``         | ``eng_reset_engine``   |
| engine reset                       |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+
| Access in the first clock after    | ``access in the first clock after rst_n in mid-job`` | ``eng_reset_rstn``     |
| ``rst_n`` in mid-job               |                                                      |                        |
+------------------------------------+------------------------------------------------------+------------------------+

4.1 Coverage run
----------------

``make coverage`` runs the suite of ``make test`` once, with every
testbench built for coverage, and then reports. It sets ``HLD_COVERAGE=1``
for ``scripts/run_tests.sh``, which adds ``--coverage-line`` and
``--coverage-user`` to every Verilator build (``dv/tb/build.sh`` for the
top-level testbench). Each unit testbench and each ``hld_tb`` process
writes its counts under ``build/coverage/data``. ``verilator_coverage``
merges them, and ``scripts/coverage_report.py`` counts the merged points.
The target fails when any test fails that ``make test`` would fail, so CI
can run it in place of ``make test``.

The runs marked ``plain`` in ``dv/tb/long_runs.txt`` take a second build
of the testbench without counters under ``build/coverage/tb_plain``,
because the counters double the processor time of a run. They are the four
runs that measure targets (``eng_refresh`` and the three linearization
tests), seeds 2 to 8 of ``eng_random``, and the directed runs
``eng_rollback_quarantine``, ``eng_isolation``, ``eng_late_swap``,
``eng_low_then_full`` and ``eng_mode_swap_held``. A report merged from a
full counted run without the data of these runs gave the same line and
branch figures and hit every cover point, so their counters added nothing.
The ASAP7 macro build is made without counters too. These runs are checked
and their harness cover points counted as in ``make test``, but their line,
branch and cover property counts are not in the data. ``report.txt`` names
them.

A point is counted as Verilator defines it: a line point is a block of
statements, and a branch point is one arm of an ``if``, ``case`` or
``?:``. Counts are summed over every instance, parameter set and
testbench, so a point is hit when any run reaches it. The same holds for
the cover properties, which unit testbenches that include a checker count
as well. Only files under
``rtl/`` are counted. The bound checkers and the memory models of
``dv/models`` are outside the figures. The target fails in any of the
following cases:

* line or branch coverage of the RTL below 90 %;
* a cover property of a bound checker or a cover point of the harness that
  was never reached;
* a cover point named in the table of section 4 that is missing from the
  data;
* an exclusion that matches no point, or a data line that cannot be parsed.

The report is printed and kept in ``build/coverage/report.txt``, with every
point missed in ``missed.txt`` and every point excluded in
``excluded.txt``.

Exclusions are listed in ``dv/coverage/exclusions.tsv``, one per line with
the file, the line or line range of the points and the reason. A point may
be excluded only when no input sequence can reach it in the shipped RTL,
for example the default of a case that already decodes every value of its
select, or the default of a state case that only an unused encoding
reaches. A point that is merely hard to reach gets a test.

The figures below were measured by ``make coverage`` as ``.ci/run`` calls
it, with ``JOBS=6`` on six cores of an 8-core machine that also ran
layouts. The target took 2,999 s beside the other stages of ``.ci/run``,
every test passed except those of the known-failing list, and all 63 cover
points were reached. The figures per unit folder are given in the table below, and
those per file in ``build/coverage/report.txt``.

+-----------------+--------------------------+--------------------------+
| Unit folder     | Line points hit          | Branch points hit        |
+=================+==========================+==========================+
| ``rtl/common``  | 14 of 14 (100.0 %)       | 26 of 26 (100.0 %)       |
+-----------------+--------------------------+--------------------------+
| ``rtl/engine``  | 1,108 of 1,114 (99.5 %)  | 911 of 922 (98.8 %)      |
+-----------------+--------------------------+--------------------------+
| ``rtl/regs``    | 111 of 111 (100.0 %)     | 78 of 78 (100.0 %)       |
+-----------------+--------------------------+--------------------------+
| ``rtl/top``     | none                     | 14 of 14 (100.0 %)       |
+-----------------+--------------------------+--------------------------+
| ``rtl/tx``      | 412 of 412 (100.0 %)     | 254 of 254 (100.0 %)     |
+-----------------+--------------------------+--------------------------+
| Total           | 1,645 of 1,651 (99.6 %)  | 1,283 of 1,294 (99.1 %)  |
+-----------------+--------------------------+--------------------------+

Seven points were excluded, all case defaults of the kinds above. The 17
points missed are listed in the table below.

+--------------------------------------+--------+--------------------------------------+
| File                                 | Points | Condition not reached                |
+======================================+========+======================================+
| ``hld_eng_sched_path.v``,            | 6      | A saturated fault count or deadline  |
| ``hld_eng_sched_store.v``            |        | counter, a quarantine while an       |
|                                      |        | unjudged candidate is applied and    |
|                                      |        | the default of the store's task case |
+--------------------------------------+--------+--------------------------------------+
| ``hld_eng_align_buffer.v``,          | 4      | A flat correlation peak (zero        |
| ``hld_eng_align_seq.v``,             |        | parabola denominator) and the        |
| ``hld_eng_align_log.v``              |        | logarithm of zero                    |
+--------------------------------------+--------+--------------------------------------+
| ``hld_fd_table.v``                   | 3      | Fractional delays never estimated    |
+--------------------------------------+--------+--------------------------------------+
| ``hld_eng_solver_datapath.v``,       | 3      | A zero coefficient shifted left by   |
| ``hld_eng_solver_control.v``         |        | more than 23, a substitution         |
|                                      |        | numerator past its width and a       |
|                                      |        | coefficient past its width in the    |
|                                      |        | conversion shift                     |
+--------------------------------------+--------+--------------------------------------+
| ``hld_eng_corr_ne.v``                | 1      | A clock of the issue stage with      |
|                                      |        | nothing to issue and no write grant  |
+--------------------------------------+--------+--------------------------------------+

5. Interpretations
==================

Where the specification leaves a timing open, the testbench makes the
choices in the table below.

+-----------------------------------+-----------------------------------------------+
| Case                              | Choice                                        |
+===================================+===============================================+
| Outputs during ``rst_n``          | Registered outputs show the same reset state  |
|                                   | in the last clock of ``rst_n`` and in the     |
|                                   | first clock after it, so the rule that every  |
|                                   | ready is low during ``rst_n`` and the rule    |
|                                   | that it is 1 in the first clock after cannot  |
|                                   | both hold. The readies are checked in the     |
|                                   | clock after ``rst_n`` only. Every valid and   |
|                                   | ``irq`` must be low from the second clock of  |
|                                   | ``rst_n`` on                                  |
+-----------------------------------+-----------------------------------------------+
| Interrupt flag after its event    | Set in the clock of the event or one clock    |
|                                   | later. Both are accepted                      |
+-----------------------------------+-----------------------------------------------+
| Values beyond a stated range      | ``ENG_SETTLE`` and ``ENG_OBS_OFFSET`` above   |
|                                   | 2048, ``ENG_NUM_BASIS`` above 32 and ``MODE`` |
|                                   | 3 are never written. The random register      |
|                                   | tests write 1000 in place of an               |
|                                   | ``ENG_SLOT_LEN`` of 0                         |
+-----------------------------------+-----------------------------------------------+
| Engine status in the first clocks | A read sampled in the first 8 clocks of a     |
| of a slot                         | slot belongs to the slot that just ended, as  |
|                                   | the boundary steps take these clocks          |
+-----------------------------------+-----------------------------------------------+
| Engine reset after a job ended    | A job that ended with a fault in its dispatch |
| with a fault                      | slot before the reset is not in flight, so    |
|                                   | its fault is counted. The model decides       |
|                                   | alignment faults and roll-backs at the        |
|                                   | capture end, so tests reset after the work of |
|                                   | a slot, where the design has decided them too |
+-----------------------------------+-----------------------------------------------+
| Feedback power floor              | Tests at low drive lower                      |
|                                   | ``ENG_OBS_POWER_MIN`` to 0x20, because the    |
|                                   | reset value needs an observed RMS of about    |
|                                   | 4,096, above the transmit floor of            |
|                                   | ``ENG_TX_POWER_MIN``                          |
+-----------------------------------+-----------------------------------------------+

6. Limits of the testbench
==========================

Counter saturation at 0xFFFFFFFF is not reached in simulation. It is
proved for the counter module by the formal proof of section 8. The engine interrupt
flags are checked against the engine model only. The stage 2 counts and the clock in which a pulse or clip counter
counts are checked against the model alone, and the independent count
covers stage 1. Peak cancellation arithmetic is checked against the model
only, because the linear reference does not implement it. The engine
arithmetic is checked against the fixed-point engine model, and
independently only through the solver check, the targets and the
scenario outcomes of each engine test.

7. Formal proofs
================

``make formal`` runs the SymbiYosys proofs of ``dv/formal``, two tasks at a
time, and prints one line per task with its result and its time. Each area
has a wrapper ``hld_<area>_formal.sv`` that instantiates the unit, drives
its neighbours as free inputs and keeps a reference model of the
specification in plain ``always`` blocks, so every property is an immediate
assertion. Every task must end in PASS. A failed, undecided or unrun task,
and a missing tool or file, fails the target. The outputs are written under
``build/formal``.

The same properties are written as concurrent assertions in the bound
checkers, which every testbench run executes: ``a_spec_peak`` in
``hld_cfr_chk``, ``swap_inside_period`` and ``swap_index_of_beat`` in
``hld_dpd_chk``, ``a_rst_quiet``, ``a_rst_exit_ready`` and
``a_reset_exit_ready`` in ``hld_tx_path_chk`` and the response counts in
``hld_axil_chk``, next to the checks that were there before. The scheduler
rules belong to ``hld_sched_chk``, which keeps a record of the job of each
path from its release to its completion. Against it the checker asserts the
dispatch rule of ``sched dispatch``, the release drop of ``sched account``
and the swap arming of ``sched own``, and that a job completes at its swap,
or at a slot end when it armed none. The crest reduction checker reads the
threshold of a sample in the advance after the sample enters, which is when
the stage reads it.

7.1 Proofs
----------

The proofs are listed in the table below. A prove task is a k-induction
(``smtbmc``) or a property-directed reachability proof (``abc pdr``) and
holds for every depth. A bmc task is bounded at the depth given, in clocks.
Wrapper assertions on internal registers that only shorten the induction are
not listed.

+------------------------+--------------------------------------------------+----------------------+
| Proof and task         | Properties                                       | Method               |
+========================+==================================================+======================+
| ``stream slice_prove`` | Slice entries leave in order, none lost or       | k-induction, depth 4 |
|                        | repeated. Ready and valid follow the occupancy,  |                      |
|                        | and the slice is empty after a clear             |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``stream path_prove``  | The path port slices keep order. The taken       | k-induction, depth 4 |
|                        | sample is the oldest entry, or empty and zero    |                      |
|                        | with an underflow. No port accepts a transfer in |                      |
|                        | ``rst_n`` or a path reset, and                   |                      |
|                        | ``s_axis_tx_tready`` is 1 in the first clock     |                      |
|                        | after either                                     |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``axil prove``         | One response per request, in order, with the     | k-induction, depth 8 |
|                        | held address and data. The write is performed in |                      |
|                        | the clock after both are held and the read data  |                      |
|                        | are sampled when the register file is ready.     |                      |
|                        | Quiet in reset and ready after it                |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``cfr prove``          | Every peak (section 4.1 of the interface         | k-induction, depth 4 |
|                        | specification) gets the lowest free generator or |                      |
|                        | is clipped, once, in the advance of sample ``n + |                      |
|                        | 15``. No generator starts while busy, each is    |                      |
|                        | free again 48 advances after its start and keeps |                      |
|                        | the bank of its peak                             |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``dpd prove``          | No write reaches the selected bank or the bank   | k-induction, depth 4 |
|                        | of a real beat up to the term enable stage.      |                      |
|                        | Writes are refused exactly while armed or in the |                      |
|                        | 16-advance drain. The bank changes only on an    |                      |
|                        | armed boundary beat (section 4.4 of the          |                      |
|                        | interface specification), which validates it and |                      |
|                        | records its index                                |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``sched dispatch``     | At most one dispatch per slot, of the earliest   | bmc, depth 24        |
|                        | deadline (lowest path on a tie) among the jobs   |                      |
|                        | released at this boundary, or among the pending  |                      |
|                        | jobs when none was released                      |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``sched dropped``      | No dispatch when every job released at this      | bmc, depth 24        |
|                        | boundary was dropped                             |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``sched account``      | A release whose previous job has not completed   | bmc, depth 24        |
|                        | by step 1 is dropped with a miss. A pending job  |                      |
|                        | leaves only by dispatch or a counted drop, and a |                      |
|                        | dispatched job only by completion, with a miss   |                      |
|                        | when it completes after its deadline slot        |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``sched modeoff``      | A pending job taken by a change to OFF is        | bmc, depth 24        |
|                        | discarded with no miss and no completion         |                      |
+------------------------+--------------------------------------------------+----------------------+
| ``sched own``          | Swap arming, ``GAIN_REF`` writes, capture and    | abc pdr              |
|                        | solve reach only the path of the job they belong |                      |
|                        | to. A mode changes only with no swap armed in    |                      |
|                        | clock 0 or 1 of the slot and no software request |                      |
|                        | held                                             |                      |
+------------------------+--------------------------------------------------+----------------------+

Each proof has cover tasks that reach the trigger of every property, so
that no assumption leaves a property vacuous: a full slice with a push and
a pop, every AXI4-Lite ordering and an error response, an exhausted pulse
pool, a generator reused after a clip, a swap on an offset, with period 0,
next to a boundary write and on a second swap, a write in the first clock
after the drain, two releases in one slot, a pending job dispatched in a
slot without release, release and slack drops, a late completion, a swap
completion, a swap arming and a ``GAIN_REF`` write. The cover tasks are
bounded at 8 (``stream``), 12 (``axil``), 70 (``cfr``), 24 (``dpd``), and
30 and 48 (``sched``) clocks.

7.2 Abstractions
----------------

The configurations are kept small so that the proofs finish in CI. The
table below gives what each proof leaves free or restricts.

+------------+------------------------------------------------------------------+
| Proof      | Abstraction                                                      |
+============+==================================================================+
| ``stream`` | The slice proof uses an 8-bit word. The path proof cuts the      |
|            | pulse builder, both crest reduction stages, the interpolator and |
|            | the actuator, whose outputs are free, and keeps the real widths  |
+------------+------------------------------------------------------------------+
| ``axil``   | The register file side (``wr_error``, ``rd_ready``, ``rd_data``, |
|            | ``rd_error``) is free. The master is free and need not hold its  |
|            | requests                                                         |
+------------+------------------------------------------------------------------+
| ``cfr``    | Sample components are 5-bit signed values sign-extended to 16    |
|            | bits and thresholds are below 32. Thresholds and null flags are  |
|            | held, and the pulse tables are zero, as they are outside the     |
|            | pool logic. The cover task drives a fixed train of peaks on      |
|            | every second sample                                              |
+------------+------------------------------------------------------------------+
| ``dpd``    | Beat data are zero. ``BOUNDARY_PERIOD`` and ``BOUNDARY_OFFSET``  |
|            | change only through a write, which raises the restart in its     |
|            | clock and shows the value from the next clock. Swap requests and |
|            | bank writes are free                                             |
+------------+------------------------------------------------------------------+
| ``sched``  | The release units and the coefficient store are cut, so every    |
|            | path may release at any slot and the store is ready at any time. |
|            | Capture, alignment, accumulation and solver are free units that  |
|            | are busy from their start to a done, and after an abort go idle  |
|            | at a free clock. The actuator arms in the clock after            |
|            | ``arm_req`` and takes a free boundary beat. Software swaps are   |
|            | not modelled. The slot is 8 clocks (12 for ``own`` and the       |
|            | ``GAIN_REF`` cover, so that a capturing job can finish), with    |
|            | the smallest slot length lowered from 64 to 8, which the cut     |
|            | release units allow, so the raising of a short ``ENG_SLOT_LEN``  |
|            | to 64 is not proved. A swap completion in the first clock of a   |
|            | slot is judged against the slot that ended                       |
+------------+------------------------------------------------------------------+

7.3 Results
-----------

The results of ``make formal`` as ``.ci/run`` calls it (two tasks at a
time) are given in the table below. The seconds are the elapsed time of
each task on a machine that was also running a synthesis and other builds.
The ``counter`` tasks are from a run of that proof alone on the same tree.

+------------------------+----------+----------+
| Proof and task         | Result   | Seconds  |
+========================+==========+==========+
| ``cfr prove``          | PASS     | 7        |
+------------------------+----------+----------+
| ``cfr cover``          | PASS     | 72       |
+------------------------+----------+----------+
| ``sched dispatch``     | PASS     | 52       |
+------------------------+----------+----------+
| ``sched dropped``      | PASS     | 7        |
+------------------------+----------+----------+
| ``sched account``      | PASS     | 21       |
+------------------------+----------+----------+
| ``sched modeoff``      | PASS     | 6        |
+------------------------+----------+----------+
| ``sched own``          | PASS     | 30       |
+------------------------+----------+----------+
| ``sched cover_main``   | PASS     | 36       |
+------------------------+----------+----------+
| ``sched cover_gain``   | PASS     | 55       |
+------------------------+----------+----------+
| ``dpd prove``          | PASS     | 1        |
+------------------------+----------+----------+
| ``dpd cover``          | PASS     | 4        |
+------------------------+----------+----------+
| ``stream slice_prove`` | PASS     | 0        |
+------------------------+----------+----------+
| ``stream slice_cover`` | PASS     | 0        |
+------------------------+----------+----------+
| ``stream path_prove``  | PASS     | 1        |
+------------------------+----------+----------+
| ``stream path_cover``  | PASS     | 1        |
+------------------------+----------+----------+
| ``axil prove``         | PASS     | 1        |
+------------------------+----------+----------+
| ``axil cover``         | PASS     | 1        |
+------------------------+----------+----------+
| ``counter prove``      | PASS     | 0        |
+------------------------+----------+----------+
| ``counter cover``      | PASS     | 0        |
+------------------------+----------+----------+

8. Unit testbenches
===================

Only the units whose internal timing and arithmetic the top-level ports
reach poorly keep a testbench of their own under ``dv/unit``. Each is built
from its own file list with the bound checkers, started from random initial
state and checked against a reference written for it. The benches are
listed in the table below.

+----------------+--------------------------------------------------------+
| Bench          | Unit                                                   |
+================+========================================================+
| ``cfr``        | Crest reduction stage (``hld_cfr_stage``)              |
+----------------+--------------------------------------------------------+
| ``builder``    | Pulse builder (``hld_pulse_builder``)                  |
+----------------+--------------------------------------------------------+
| ``dpd``        | Predistortion actuator (``hld_dpd_actuator``)          |
+----------------+--------------------------------------------------------+
| ``dpd_asap7``  | The same on the ASAP7 table macro model                |
+----------------+--------------------------------------------------------+
| ``capture``    | Engine capture (``hld_eng_capture``)                   |
+----------------+--------------------------------------------------------+
| ``align``      | Engine alignment (``hld_eng_align``)                   |
+----------------+--------------------------------------------------------+
| ``corr``       | Engine accumulator (``hld_eng_corr``)                  |
+----------------+--------------------------------------------------------+
| ``solver``     | Engine solver (``hld_eng_solver``)                     |
+----------------+--------------------------------------------------------+
| ``sched``      | Engine scheduler (``hld_eng_sched``)                   |
+----------------+--------------------------------------------------------+

The ``sched`` bench runs its schedules against a reference kept at slot
level, which writes ``QUARANTINE_CLEAR`` only for a path with no job. In the
last clock of every slot it compares ``JOB_STATUS``, ``FAULT_COUNT``,
``MISS_COUNT``, ``COMPLETE_COUNT``, ``MIN_SLACK``, ``GAIN_REF``, the mode,
the captured path and the armed swaps with the reference, and the
``DEADLINE_MISS`` events (``ev_miss``) counted since the start with its
misses. The main random schedule runs 420 slots, in which every job that
loses the earliest deadline is served before its slack runs out. Eight
further schedules of 50 slots each draw their periods, phases and deadlines
at random, with a slack of 0 to 4 slots at a release and one deadline in
ten below two slots, so that jobs are dropped for their slack. The bench
fails unless these reach a slack drop, two slack drops at one boundary, a
slack drop in a slot without a release and a slack drop at a boundary that
also drops a release of the same path. A directed case places the clear one
clock before, in and one clock after a capture fault of the same path that
reaches ``ENG_FAULT_LIMIT``, with the outcomes of sections 6.6 and 7 of the
interface specification. A second directed case drives software swaps armed
in clocks 0 to 2 and held requests around ten ``MODE`` changes of one path
and writes its coefficient store in clock 0, 1 or 2, with the outcomes of
section 6.8.

Three more directed cases follow sections 5.6, 5.7 and 6.1 of the interface
specification. The first writes ``ENG_SLOT_LEN`` in the clock before the
last clock of slot 0, in its last clock and in clock 0 of slot 1, and
checks the lengths of slots 0 to 2. The second writes ``ENG_FAULT_LIMIT`` 1
in clock 4 or 5 of the dispatch slot of a MONITOR job that ends with a
capture fault, which quarantines the path only for the write of clock 4.
The third reads the last good window of an ADAPT path before and after the
load of its starting vector, before the swap of that load, through MONITOR
jobs and coefficient store writes, after a load that ends with a
conversion fault and after the load of a new starting vector.

Three short-slot cases follow the smallest slot length of section 6.1. The
first writes ``ENG_SLOT_LEN`` 0, 1, 63, 64 and 65, and in the last clock
and clock 0 of 64-clock slots, and checks the slot starts. In the second a
MONITOR job cut in capture by a 64-clock slot ends in clock 7 of the next
slot. In the third ``ENG_SLOT_LEN`` 0, 8, 34 and 63 give 64-clock slots
with a capture in clock 5 of every slot.

A directed case of section 5.7 ends the solve of path 0 in the last clock
of its solve slot, or 40 clocks before the end, so that its save runs on
into the next slot, in which the solve of path 1 starts in clock 1. A third
run adds coefficient store writes of a path in OFF, one every three clocks,
around the boundary. In each run the solve window must read the vector of
path 0 in all 32 entries, with ``ENG_STATUS[7:6]`` 0, until the save of
path 1 moves it, and the next job of path 0 must load that vector as its
applied set.

The directed cases of slack drops are listed in the table below. Their
expected captured paths, ``JOB_STATUS``, ``MIN_SLACK``, ``MISS_COUNT``,
``COMPLETE_COUNT`` and event counts were worked out from section 6.1 of the
interface specification, and both the reference and the design are checked
against them. Every job runs in MONITOR without a fault unless the table
says otherwise.

+------------------+-------------------------------------------------------+
| Case             | Schedule and result                                   |
+==================+=======================================================+
| ``edf loser``    | Path 0 loses to an earlier deadline in slot 0 and is  |
|                  | dropped with ``MIN_SLACK`` -1 in slot 2, which has no |
|                  | release and stays idle. Its next release is pending   |
|                  | and dropped again in slot 6                           |
+------------------+-------------------------------------------------------+
| ``two paths``    | Paths 1 and 2 lose a tie to path 0 and are dropped at |
|                  | the same boundary, once next to a release of path 3   |
|                  | and once in a slot without a release                  |
+------------------+-------------------------------------------------------+
| ``own release``  | A path with a period of one slot loses a tie. At the  |
|                  | next boundary its new release is dropped in step 2    |
|                  | and its pending job in step 3, two misses in one      |
|                  | slot, and the following release runs                  |
+------------------+-------------------------------------------------------+
| ``short          | Deadlines of 1 and 0 slots drop every release at once |
| deadline``       | (``MIN_SLACK`` -1 and -2). These releases keep an     |
|                  | older pending job from their slots until it is        |
|                  | dropped for its slack                                 |
+------------------+-------------------------------------------------------+
| ``fault count``  | A capture gap, then a slack drop of the same path.    |
|                  | The drop keeps the consecutive-fault count and raises |
|                  | no fault, and the committed job after it clears the   |
|                  | count                                                 |
+------------------+-------------------------------------------------------+

The faults in the table below are deliberate test bugs. Each was applied
to a copy of the committed tree under ``build/``, never to the product
sources, and ``unit/sched`` was run on the copy with this bench and with
the bench as it was before the slack drops were added. A fault is caught
when the run fails.

+-------+-------------------------------------+------------------------------+-----------+
| Fault | Change in ``hld_eng_sched_path``    | Caught by                    | Earlier   |
|       | (P9 in ``hld_eng_regs``)            |                              | bench     |
+=======+=====================================+==============================+===========+
| P1    | Slack ``d - t - 1``                 | ``MIN_SLACK`` in every       | Caught    |
|       |                                     | schedule and case            |           |
+-------+-------------------------------------+------------------------------+-----------+
| P2    | Drop one slot late (slack below -1) | Captured path and            | Passed    |
|       |                                     | ``JOB_STATUS`` in the cases  |           |
|       |                                     | and short-deadline schedules |           |
+-------+-------------------------------------+------------------------------+-----------+
| P3    | Slack drop without a miss           | ``MISS_COUNT`` and           | Passed    |
|       |                                     | ``DEADLINE_MISS`` events     |           |
+-------+-------------------------------------+------------------------------+-----------+
| P4    | Slack drop keeps the last outcome   | ``JOB_STATUS``               | Passed    |
+-------+-------------------------------------+------------------------------+-----------+
| P5    | Dropped job stays pending           | Captured path, ``JOB_STATUS``| Passed    |
+-------+-------------------------------------+------------------------------+-----------+
| P6    | ``MIN_SLACK`` ignores negative      | ``MIN_SLACK``                | Passed    |
|       | slack                               |                              |           |
+-------+-------------------------------------+------------------------------+-----------+
| P7    | Slack drop clears the               | ``JOB_STATUS`` in ``fault    | Passed    |
|       | consecutive-fault count             | count`` and the              |           |
|       |                                     | short-deadline schedules     |           |
+-------+-------------------------------------+------------------------------+-----------+
| P8    | Slack of jobs released at this      | ``MIN_SLACK`` in every       | Caught    |
|       | boundary only                       | schedule and case            |           |
+-------+-------------------------------------+------------------------------+-----------+
| P9    | ``MIN_SLACK`` read without sign     | ``MIN_SLACK``                | Passed    |
|       | extension                           |                              |           |
+-------+-------------------------------------+------------------------------+-----------+
| P10   | Miss of a release drop one clock    | ``a_release_drop`` of        | Caught    |
|       | late                                | ``hld_sched_chk``            |           |
+-------+-------------------------------------+------------------------------+-----------+
| P11   | No miss for a slack drop at a       | ``MISS_COUNT`` and events in | Passed    |
|       | boundary that drops a release of    | ``own release`` and the      |           |
|       | the same path                       | short-deadline schedules     |           |
+-------+-------------------------------------+------------------------------+-----------+

Two directed cases follow the rule of section 6.1 of the interface
specification that a period of 0 releases a job in slot ``P`` only. All
four paths run MONITOR jobs with a deadline of 4 slots for 24 slots, and no
two paths release in the same slot. Every release is therefore dispatched
in its own slot, and a release in any other slot would be dispatched as
well. ``JOB_PERIOD`` and ``JOB_PHASE`` are written in a given clock of a
slot. The reference takes a write made up to clock 2 of slot ``t`` at the
boundary of slot ``t + 1`` and a later one at the boundary of slot
``t + 2``, as sections 5.6 and 7 state. In every slot the releases of the
reference and the captured path of the design are checked against the
release slots given in the table below, which were worked out from section
6.1, and the reference is compared with the design as in the random
schedules. After the last slot each path must read a committed
``JOB_STATUS``, a ``MISS_COUNT`` of 0 and one completion per release.

+-------------------------+------+-----------------------------------+-------------------+
| Case                    | Path | Period, phase and writes          | Release slots     |
+=========================+======+===================================+===================+
| ``period_zero_reset``   | 0    | Period 0, phase 0                 | 0                 |
|                         +------+-----------------------------------+-------------------+
|                         | 1    | Period 0, phase 3                 | 3                 |
|                         +------+-----------------------------------+-------------------+
|                         | 2    | Period 4, phase 1. Period 0       | 1, 5              |
|                         |      | written in clock 2 of slot 8      |                   |
|                         +------+-----------------------------------+-------------------+
|                         | 3    | Period 4, phase 2. Period 0       | 2, 6, 10          |
|                         |      | written in clock 3 of slot 9      |                   |
+-------------------------+------+-----------------------------------+-------------------+
| ``period_zero_running`` | 0    | Period 3, phase 9. Period 0       | 9                 |
|                         |      | written in clock 100 of slot 4    |                   |
|                         +------+-----------------------------------+-------------------+
|                         | 1    | Period 2, phase 0. Period 0 and   | 0, 2, 4, 6, 8, 11 |
|                         |      | phase 11 written in clocks 100    |                   |
|                         |      | and 101 of slot 7                 |                   |
|                         +------+-----------------------------------+-------------------+
|                         | 2    | Period 0, phase 1. Period 5       | 1, 16, 21         |
|                         |      | written in clock 100 of slot 12   |                   |
|                         +------+-----------------------------------+-------------------+
|                         | 3    | Period 1, phase 13. Period 0      | 13, 14            |
|                         |      | written in clock 3 of slot 13     |                   |
+-------------------------+------+-----------------------------------+-------------------+

The cases catch a release test fault, applied to a copy of the tree, that
inverts the comparison of the slot with the phase for a period of 0
(``exact_next`` in ``hld_eng_sched_release``). The run stops on
``a_dispatch_candidate`` of ``hld_sched_chk`` in slot 1 of
``period_zero_reset``, and with that checker left out of the build the
checks of each case fail from slot 1 on.

The ``sched`` bench also runs the starting vectors of two paths in
consecutive slots of 64 clocks, a starting vector loaded into the set slot
that the solve window shows, and an engine reset inside the second copy.
Its stub conversion takes at least 1,024 clocks, the least that forming
and loading 512 table entries takes in the design. A stub conversion
that faults ends in clock ``start + ENG_NUM_BASIS + 8``, where the solver
ends one whose first table entry is out of range. Faulting starting
vectors are copied beside and into the set slot of the solve window, with
the window read over the copy and after the fault, and in solve slots too
short for the copy, which must end as overruns with no conversion.
``hld_sched_store_chk`` fails a run in which a conversion ends before the
copy of its starting vector into the set slot.

The bench also cuts the save of a solved vector with an engine reset that
begins 0, 1, 5, 40, 100 or 130 clocks after the solve end and lasts 2 or
200 clocks. The save goes beside the set slot that the solve window shows,
or into it after a rolled-back candidate, in quiet runs and in runs with
solve window reads and store writes of an OFF path at the fastest pace of
the register file. A solve that ends before the first clock of the reset
must be stored whole. Every word read during the store must be of the old
or the new vector, and the window must hold the new vector after it. A
solve that ends in the first clock of the reset is not stored. Four more
cases begin the reset while the save still waits behind a load. In two
cases the slots after the reset are 64 clocks long, so the copy of the
next starting vector is requested while the save runs and must start
after it. At the pace of the traffic the save has ended before the resets
at 130 clocks, which therefore check a reset after the save. ``hld_sched_store_chk`` fails a run in which
a save request is dropped, or a save stops early, writes outside its set
slot, leaves a word unwritten or does not move the solve window, with or
without an engine reset.

The actuator accepts a table or term write at any time and drops it while
its writes are blocked, so the ``dpd`` bench drives such writes and expects
them dropped with no checker message. The register file must refuse these
writes and never forward them, which the register file checker asserts
(``a_no_blocked_dpd_write``).

The half-band interpolator, transmit path, RAM wrapper and register file
benches were removed. The checks they made are now made by the top-level
tests or the proof given in the table below.

+-------------------------------------------+-------------------------------------------+
| Former check                              | Now made by                               |
+===========================================+===========================================+
| Interpolator lanes bit-exact with stalls, | Every test, through the path model and    |
| empty samples and clears                  | the linear reference (``flow``,           |
|                                           | ``reset_path``)                           |
+-------------------------------------------+-------------------------------------------+
| Lane 1 saturated high and low             | ``hb_saturation``                         |
+-------------------------------------------+-------------------------------------------+
| Path ready, valid, underflow, stalls and  | ``flow``, ``reg_counters``,               |
| path resets                               | ``reset_path``                            |
+-------------------------------------------+-------------------------------------------+
| Input-to-DAC latency                      | ``latency``                               |
+-------------------------------------------+-------------------------------------------+
| No pulse, clip, swap or switch event with | Every test, through the counters and      |
| unconfigured banks                        | interrupt flags compared with the model   |
+-------------------------------------------+-------------------------------------------+
| Tap index and data towards the engine     | Engine tests only, through the captures   |
|                                           | that the engine model repeats from its    |
|                                           | own path model                            |
+-------------------------------------------+-------------------------------------------+
| RAM wrapper read timing, behavioural      | Engine tests that use the stores and      |
| branch                                    | buffers (``eng_regs``, ``eng_lstsq``),    |
|                                           | through their results only                |
+-------------------------------------------+-------------------------------------------+
| RAM wrapper read timing, macro branch     | ``hld_tb_macros/swap``,                   |
|                                           | ``hld_tb_macros/eng_regs``, through their |
|                                           | results only                              |
+-------------------------------------------+-------------------------------------------+
| Register reset values, access types,      | ``reg_reset``, ``reg_access``             |
| unmapped addresses, sign extension        |                                           |
+-------------------------------------------+-------------------------------------------+
| Counter counting and clearing             | ``reg_counters``, ``cfr_counter_clear``   |
+-------------------------------------------+-------------------------------------------+
| Counter saturation at 0xFFFFFFFF          | Formal proof of section 8                 |
+-------------------------------------------+-------------------------------------------+
| Path reset of counters and status         | ``reset_path``                            |
+-------------------------------------------+-------------------------------------------+
| Commit and swap refusals                  | ``cfr_commit_rules``,                     |
|                                           | ``swap_write_block``                      |
+-------------------------------------------+-------------------------------------------+
| Every interrupt source of every path,     | ``irq_sources``, ``reg_irq``              |
| masking, clears of disabled flags         |                                           |
+-------------------------------------------+-------------------------------------------+
| Boundary rule written while a swap is     | ``boundary_armed``                        |
| armed                                     |                                           |
+-------------------------------------------+-------------------------------------------+
| Read sampled in the clock of a write,     | ``reg_axi_random``                        |
| random traffic against a model            |                                           |
+-------------------------------------------+-------------------------------------------+
| Register port usable through an engine    | ``eng_reset_engine``, ``obs``             |
| reset                                     |                                           |
+-------------------------------------------+-------------------------------------------+

9. Counter saturation proof
===========================

The saturating event counter (``hld_event_counter``) is proved with
SymbiYosys from ``dv/formal/counter``. The ``prove`` task shows by
induction at the design width of 32 bits that a full counter never wraps,
that an event below full scale adds exactly one, that no event leaves the
count unchanged, and that a clear in the clock of an event reads 1. The
``cover`` task reaches a full counter that holds with events still arriving
at a width of 3 bits, because a bounded run cannot reach 2^32 events.

.. code-block:: sh

   sby -f dv/formal/counter/hld_counter_formal.sby prove
   sby -f dv/formal/counter/hld_counter_formal.sby cover

Both tasks pass. ``make formal`` runs them with the proofs of section 7.

10. Mutants
===========

The mutant table ``dv/mutants/mutants.tsv`` holds deliberate test bugs,
each a one-line fault applied only to a copy of the tree. It has 36 rows:
28 of the first draw of 30 lines over the transmit, register and common
units (one line is gone and one row does not build), and 8 of a later
draw of 10 over the engine units (two lines are gone). Each draw took as
many control lines as data lines. Every row names the test that must catch
it, a unit testbench, one top-level test with its seed or a project check
(``check/lint``), and ``dv/mutants/README.rst`` gives the rules of the table
and the flow.

``make mutants`` runs every row, ``JOBS`` at a time, and
``MUTANT_UNITS`` limits it to some units. Continuous integration runs the
units of ``dv/mutants/ci_units.txt``, which lists every unit, and leaves
out no row (``dv/mutants/ci_skip.txt`` is empty). A survivor is
accepted only with an equivalence proof, kept in ``dv/mutants/proofs``, or
as one of at most two waivers, each with its reason in
``dv/mutants/waivers.tsv``. ``make mutants`` runs the proof of every
selected row that its waiver names, and fails unless each proof passes.
The survivors and their disposition are given in the table below.

+-------+----------+------------------------------------------------------+
| Row   | Kind     | Reason and proof                                     |
+=======+==========+======================================================+
| m09   | Waived   | Reset value of an actuator square register. It is    |
|       |          | read only for the two empty beats that follow a      |
|       |          | reset or clear. Not proved                           |
+-------+----------+------------------------------------------------------+
| m11   | Proved   | Redundant sign bit of the crest stage sum.           |
|       |          | ``sby -f cfr_stage.sby sums`` passes                 |
+-------+----------+------------------------------------------------------+
| m14   | Proved   | Reset value of the pair registers, removed by the    |
|       |          | output rounding. ``sby -f cfr_stage.sby sums``       |
|       |          | passes                                               |
+-------+----------+------------------------------------------------------+
| m15   | Proved   | Redundant sign bit of a generator product.           |
|       |          | ``sby -f cfr_stage.sby product`` passes              |
+-------+----------+------------------------------------------------------+
| m38   | Proved   | Reset value of the LOG helpers' done flag, never     |
|       |          | read in the clock after a clear.                     |
|       |          | ``sby -f align_log.sby`` passes                      |
+-------+----------+------------------------------------------------------+

The results of the last run of every row with the flow of ``.ci/run`` are
given in the table below. Killed rows failed their test, and
every baseline passed. An earlier run found the line of m03 gone, and the
row has left the table since.

+-------+---------+--------------------------------+--------------------+
| Row   | Unit    | Test                           | Result             |
+=======+=========+================================+====================+
| m01   | regs    | ``reg_access``, seed 1         | Killed             |
+-------+---------+--------------------------------+--------------------+
| m02   | path    | ``flow``, seed 1               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m04   | cfr     | ``unit/cfr``                   | Killed             |
+-------+---------+--------------------------------+--------------------+
| m05   | builder | ``unit/builder``               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m06   | regs    | ``reg_reset``, seed 1          | Killed             |
+-------+---------+--------------------------------+--------------------+
| m07   | dpd     | ``unit/dpd``                   | Killed             |
+-------+---------+--------------------------------+--------------------+
| m08   | path    | ``flow``, seed 1               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m09   | dpd     | ``unit/dpd``                   | Survived, waived   |
+-------+---------+--------------------------------+--------------------+
| m10   | regs    | ``swap_write_block``, seed 1   | Killed             |
+-------+---------+--------------------------------+--------------------+
| m11   | cfr     | ``unit/cfr``                   | Survived, proved   |
+-------+---------+--------------------------------+--------------------+
| m12   | builder | ``unit/builder``               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m13   | path    | ``reg_reset``, seed 1          | Killed             |
+-------+---------+--------------------------------+--------------------+
| m14   | cfr     | ``unit/cfr``                   | Survived, proved   |
+-------+---------+--------------------------------+--------------------+
| m15   | cfr     | ``unit/cfr``                   | Survived, proved   |
+-------+---------+--------------------------------+--------------------+
| m16   | builder | ``unit/builder``               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m17   | common  | ``cfr_clip``, seed 1           | Killed             |
+-------+---------+--------------------------------+--------------------+
| m18   | regs    | ``reg_access``, seed 1         | Killed             |
+-------+---------+--------------------------------+--------------------+
| m19   | builder | ``unit/builder``               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m20   | cfr     | ``unit/cfr``                   | Killed             |
+-------+---------+--------------------------------+--------------------+
| m21   | regs    | ``reg_reset``, seed 1          | Killed             |
+-------+---------+--------------------------------+--------------------+
| m22   | cfr     | ``unit/cfr``                   | Killed             |
+-------+---------+--------------------------------+--------------------+
| m23   | path    | ``flow``, seed 1               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m24   | regs    | ``reg_reset``, seed 1          | Killed             |
+-------+---------+--------------------------------+--------------------+
| m25   | cfr     | ``check/lint``                 | Killed             |
+-------+---------+--------------------------------+--------------------+
| m26   | dpd     | ``unit/dpd``                   | Killed             |
+-------+---------+--------------------------------+--------------------+
| m27   | regs    | ``reg_reset``, seed 1          | Killed             |
+-------+---------+--------------------------------+--------------------+
| m29   | common  | ``cfr_clip``, seed 1           | Killed             |
+-------+---------+--------------------------------+--------------------+
| m30   | regs    | ``swap``, seed 1               | Killed             |
+-------+---------+--------------------------------+--------------------+
| m31   | sched   | ``unit/sched``                 | Killed             |
+-------+---------+--------------------------------+--------------------+
| m32   | align   | ``unit/align``                 | Killed             |
+-------+---------+--------------------------------+--------------------+
| m33   | sched   | ``unit/sched``                 | Killed             |
+-------+---------+--------------------------------+--------------------+
| m34   | solver  | ``unit/solver``                | Killed             |
+-------+---------+--------------------------------+--------------------+
| m35   | solver  | ``unit/solver``                | Killed             |
+-------+---------+--------------------------------+--------------------+
| m36   | align   | ``unit/align``                 | Killed             |
+-------+---------+--------------------------------+--------------------+
| m37   | sched   | ``unit/sched``                 | Killed             |
+-------+---------+--------------------------------+--------------------+
| m38   | align   | ``unit/align``                 | Survived, proved   |
+-------+---------+--------------------------------+--------------------+

Row m25 adds a second writer of ``wide_reg[16]`` that Verilator orders
before the original one, so no simulation can catch it. It is killed by
``make lint``, whose Verilator pass warns that the loop body selects element
15 outside the array. Row m28 turned the tap loop of ``hld_cfr_gen`` into a
loop of about 2^31 iterations. Every simulation of it ended on the 600 s
wall-clock limit, which is no kill, and ``yosys read_slang``, the front end
of ``make elab`` and ``make synth``, refuses it on its unroll limit. The row
has left the table because it does not build.

The full run of ``make mutants`` on 4 jobs took 2,259 s (38 minutes) on the
shared 8-core machine, whose load average stayed near 18 from other builds.
That run still compiled the model with optimisation. Its rows and
baselines add up to 7,564 s of single-job time, of which the register file
row m10 and the divider rows m17 and m29 took 868 s, 893 s and 649 s,
because their faults sit in the large Verilator output files of the root
or of every transmit path.

The mutant builds now compile the model without optimisation. The units of
continuous integration at that time (28 rows, every unit except ``cfr``) ran
with
``make mutants MUTANT_UNITS="..." JOBS=2`` in 542 s (9 minutes) on the same
machine at a load average near 14, and passed with 26 rows killed, m09
waived and m38 proved. Rows m10, m17 and m29 took 94 s, 92 s and 81 s. No
full run on 4 jobs was made with this build.

With the crest stage in continuous integration and the equivalence proofs
run by the target, ``make mutants`` as ``.ci/run`` calls it (35 rows, m28
left out), run by itself with ``JOBS=2``, took 795 s on the same machine at a
load average between 4 and 8. It passed with 29 rows killed, m11, m14, m15
and m38 proved and m09 and m25 waived. The proofs took 11 s
(``cfr_stage.sby sums``), 42 s (``product``) and 5 s (``align_log.sby``).

With m25 on ``check/lint`` and m28 out of the table, ``make mutants
MUTANT_UNITS=cfr JOBS=2`` ran the 7 rows of the crest stage in 362 s on the
same machine at a load average near 17. It passed with m04, m20, m22 and
m25 killed and m11, m14 and m15 proved. The seconds of each row are given
in the table below.

+----------------------------+------------+---------+
| Row, baseline or proof     | Result     | Seconds |
+============================+============+=========+
| Baseline ``unit/cfr``      | Passed     | 39      |
+----------------------------+------------+---------+
| Baseline ``check/lint``    | Passed     | 123     |
+----------------------------+------------+---------+
| m04                        | Killed     | 34      |
+----------------------------+------------+---------+
| m11                        | Proved     | 32      |
+----------------------------+------------+---------+
| m14                        | Proved     | 26      |
+----------------------------+------------+---------+
| m15                        | Proved     | 34      |
+----------------------------+------------+---------+
| m20                        | Killed     | 37      |
+----------------------------+------------+---------+
| m22                        | Killed     | 44      |
+----------------------------+------------+---------+
| m25                        | Killed     | 83      |
+----------------------------+------------+---------+
| ``cfr_stage.sby sums``     | PASS       | 52      |
+----------------------------+------------+---------+
| ``cfr_stage.sby product``  | PASS       | 175     |
+----------------------------+------------+---------+

The whole set as ``.ci/run`` calls it (``make mutants JOBS=2`` over the
units of ``dv/mutants/ci_units.txt``, 35 rows and none left out), run by
itself, took 1,527 s at a load average near 20 from other builds. It passed
with 30 rows killed, m11, m14, m15 and m38 proved and m09 waived. The
proofs took 36 s (``cfr_stage.sby sums``), 135 s (``product``) and 15 s
(``align_log.sby``).

That set did not hold row m30, the decode of ``SWAP_REQ`` in
``hld_path_regs.v``, whose fault moved the swap request from ``SWAP_REQ``
writes to every other accepted write with bit 0 set. The write refusal has
since been split into a ready term from the decode and the registers and a
bar from the late input ports, and m30 sits on the ready term
(``swap_ready``), where it fires on every other write with bit 0 set,
refused and read-only writes included, while no swap is in flight or
armed and the engine does not take the path. The row ran by itself
with ``make mutants MUTANT_UNITS=regs MUTANT_ROWS=m30 JOBS=2`` in 116 s at a
load average near 19. The baseline of ``swap`` passed in 66 s, and the row
was killed in 50 s. The bound checker of the actuator reported a swap
request while a swap was armed, table writes were refused, and the DAC
output, ``SWAP_INDEX`` and ``DPD_BANK`` differed from the model.

11. Gate-level simulation
=========================

Two checks run on netlists with the ASAP7 cells of the platform and the
macro models of ``dv/models``. Icarus takes the Verilog cell models
(``platforms/asap7/verilog/stdcell`` of the flow, the RVT files and
``empty.v`` for the physical-only cells), Verilator takes views of the same
cells written from the Liberty files (section 11.1). The first runs a short
top-level test on the netlist in Verilator and requires its port trace to
be identical to that of the RTL run of the same test on the same seed. The
second starts the netlist from X in Icarus and requires every control
output to be known within the reset time of the specification (section
3.1). Without ``GLS_UNIT`` both take the whole-design netlist of
``make synth``. With ``GLS_UNIT`` they take the routed netlist of that unit's
layout (``6_final.v``) and compare it against the unit's RTL instead of
running the top-level test. ``NETLIST`` names another netlist, for example
the synthesis netlist of a layout run.

11.1 Top-level test on the netlist
----------------------------------

``make gls`` builds the top-level testbench twice: on the RTL with the
macro models (``HLD_TB_MACROS=1``) and the bound checkers, and on the
netlist, which ``dv/tb/build.sh`` takes from the file list named by
``HLD_TB_NETLIST`` in place of the RTL and the checkers. The harness only
uses ports, so the same harness drives both. Both builds run ``GLS_TEST``
(``reg_access`` by default, 15,752 clocks) with seed ``GLS_SEED`` (1).

``HLD_TB_PORT_TRACE=FILE`` makes the harness write a port trace without
changing any stimulus. The trace holds the following lines:

+-------------+-----------------------------------------------------------+
| Line        | Written                                                   |
+=============+===========================================================+
| ``dac``     | Every DAC handshake, with clock, path and both samples    |
+-------------+-----------------------------------------------------------+
| ``rresp``   | Every read response handshake, with response and data     |
+-------------+-----------------------------------------------------------+
| ``bresp``   | Every write response handshake, with response             |
+-------------+-----------------------------------------------------------+
| ``control`` | Every change of ``s_axis_tx_tready``,                     |
|             | ``m_axis_dac_tvalid``, ``irq``, ``s_axis_obs_tready``,    |
|             | the AXI4-Lite ready and valid outputs and                 |
|             | ``obs_path_sel``                                          |
+-------------+-----------------------------------------------------------+

The check passes when the RTL run passes, its trace holds DAC beats of
every path and at least one read, every trace line parses, the two traces
are identical and the netlist run passes the harness's own checks against
the reference models. ``GLS_HIER_BLOCKS`` names RTL modules whose netlist
modules Verilator builds once each as hierarchy blocks, compiled without
optimization, and ``GLS_RTL_TB`` names an RTL harness built from the same
tree instead of building one.

Verilator takes each cell as a module that ``scripts/gls_cells.sh`` has
Yosys write from the cell's function in the Liberty files of the platform
(``GLS_CELLS=verilog`` selects the Verilog models). With the Verilog models,
whose flip-flops are tables, Verilator did not keep the nonblocking order
between flip-flops: in the product pipeline of the pulse builder the third
stage took the value that the second had stored at the same edge, which
gave 73,801 mismatches in 20,000 clocks on that module, and none with the
Liberty views. Icarus takes the Verilog models, whose tables also define X.

11.2 Reset from X
-----------------

``make gls-reset`` compiles the netlist in Icarus with a generated bench
(``dv/gls/gls_bench.py``). Every register starts at X, every input other
than ``rst_n`` is driven with random known values from time 0, ``rst_n`` is
low for 8 clocks and high for 8. From the clock after the first edge that
samples ``rst_n`` low, the following must hold:

* every control output is known: each ``tvalid`` and ``tready``, ``irq``,
  ``obs_path_sel`` and the AXI4-Lite ready, valid and response outputs;
* every ``tready``, ``tvalid``, AXI4-Lite ready and valid and ``irq`` is
  low, up to the clock in which the first edge samples ``rst_n`` high;
* in the clock after that edge ``s_axis_tx_tready``, ``s_axis_obs_tready``
  and the AXI4-Lite ``awready``, ``wready`` and ``arready`` are 1.

The bench prints the clock from which each output stays known, data
outputs included.

11.3 Unit netlists
------------------

``make gls GLS_UNIT=<unit>`` builds the unit's RTL, with the size defines of
its layout from ``syn/pnr_units.mk``, and its netlist side by side in one
Verilator build. The netlist's modules are renamed with the prefix
``gate_`` so that both can be elaborated together. Every input other than
``clk`` and ``rst_n`` gets the same random value in both, uniform or with
the weight or mask given for the unit in ``dv/gls/units.txt``. ``rst_n`` is
low for the first 16 clocks, and from then on every output is compared in
every clock, just before the rising edge, for 20,000 clocks. A unit without
``rst_n`` (a combinational unit or the RAM wrapper) is compared from the
first clock. A unit laid out with top parameters (``VERILOG_TOP_PARAMS`` in
its flow settings) has its RTL elaborated with the same values. Every RTL
port must have the width of its netlist port, or no clock is run and the
check fails. The run prints
how often each output changed and the count and first and last clock of
its mismatches. A data output that is not reset can carry a qualifier
(``pulse_bank0?null_bank0=0`` for the pulse builder), so it is compared
only while the RTL marks it valid. The compiler runs without optimization,
and a 17,800-cell unit builds in about a minute.

A whole-design netlist holds one module for every set of parameters, which
the slang front end shares between instances. The unit's module and the
modules below it are taken out of the netlist and compared against the
unit's RTL, which checks every instance that shares the module. A unit
whose RTL is instantiated with more than one set of parameters is refused.

``make gls-reset GLS_UNIT=<unit>`` runs the reset bench of section 11.2 on
the unit's netlist. The control outputs of each unit are listed in
``dv/gls/units.txt`` (the one-bit flags, ready, valid, response and result
outputs), and a unit without control outputs must have every output known.
The register file also has its AXI4-Lite ready and valid outputs and
``irq`` checked low through the reset. A unit without ``rst_n`` must have
its control outputs known after the eight clocks of the reset bench, in
which its inputs are known.

Two runs on the half-band netlist showed that the checks can fail: with one
``XNOR2x2`` cell of the netlist replaced by an ``XOR2x2``, the compare (on
the Verilog cell models) counted 65 mismatches in 20,000 clocks, and the
reset bench asked for known outputs before the first edge reported
``out_real`` unknown.

Each check fails when its netlist, a cell model or a Liberty file is
missing, when a tool fails, when a log or trace line does not parse, when a
build or run exceeds ``GLS_BUILD_TIMEOUT`` or ``GLS_RUN_TIMEOUT`` seconds,
and for the whole design when the resident memory of a step exceeds
``GLS_MEMORY_MB`` (18,432 MB) or the machine has less than
``GLS_AVAILABLE_MB`` (1,536 MB) left.

11.4 Results
------------

The whole-design netlist is ``1_2_yosys.v`` of ``make synth`` on the
earlier RTL of sections 2 and 3 of the synthesis results (573,761 cells in
64 modules, about 2.8 million once the shared modules are counted for every
instance). The routed netlists are the ``6_final.v`` of the laid-out units
of section 4.3 of the synthesis results, and ``eng_regs`` was checked again
on its layout of this release's RTL. Each netlist was compared with the RTL
that it was built from. The runs with seed 1 are given in the table below.

+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Check                       | Netlist                      | Result                     | Make target                          |
+=============================+==============================+============================+======================================+
| Top-level test              | Whole design                 | Not run, the netlist build | ``make gls``                         |
| ``reg_access`` against the  |                              | does not fit the machine   |                                      |
| RTL                         |                              |                            |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Reset from X                | Whole design                 | Not run, the Icarus build  | ``make gls-reset``                   |
|                             |                              | does not fit the machine   |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit against RTL, 20,000    | Routed ``halfband``,         | Pass, no mismatch          | ``make gls GLS_UNIT=<unit>``         |
| clocks                      | ``cfr_gen``, ``cfr_cordic``, |                            |                                      |
|                             | ``capture``, ``actuator``,   |                            |                                      |
|                             | ``solver_front``,            |                            |                                      |
|                             | ``solver_conv``,             |                            |                                      |
|                             | ``corr_ne``, ``align_lag``,  |                            |                                      |
|                             | ``align_filter``,            |                            |                                      |
|                             | ``builder``,                 |                            |                                      |
|                             | ``solver_datapath``,         |                            |                                      |
|                             | ``solver_control``,          |                            |                                      |
|                             | ``eng_regs``,                |                            |                                      |
|                             | ``solver_reader``,           |                            |                                      |
|                             | ``align_hold`` and           |                            |                                      |
|                             | ``align_log``                |                            |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit reset from X           | The same 17 routed units     | Pass, every control output | ``make gls-reset GLS_UNIT=<unit>``   |
|                             |                              | known from clock 1         |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit against RTL, 20,000    | Routed ``align_buffer``,     | Pass, no mismatch          | ``make gls GLS_UNIT=<unit>``         |
| clocks, seeds 1 to 3        | ``corr_control``,            |                            |                                      |
|                             | ``engine_control``,          |                            |                                      |
|                             | ``solver_select``, ``ram``,  |                            |                                      |
|                             | ``path_control``,            |                            |                                      |
|                             | ``slice_in``, ``slice_out``, |                            |                                      |
|                             | ``write_select`` and         |                            |                                      |
|                             | ``align_seq``                |                            |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit reset from X, seeds 1  | The same units but ``ram``   | Pass, every control output | ``make gls-reset GLS_UNIT=<unit>``   |
| to 3                        |                              | known from clock 1         |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit against RTL and reset  | Routed ``align_peak``,       | Pass, no mismatch, every   | ``make gls GLS_UNIT=<unit>``,        |
| from X, 20,000 clocks, seed | ``align_gain``,              | control output known from  | ``make gls-reset GLS_UNIT=<unit>``   |
| 1                           | ``align_divider`` and        | clock 1                    |                                      |
|                             | ``corr_target``              |                            |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit reset from X           | Routed ``ram``               | Fails: its one output      | ``make gls-reset GLS_UNIT=ram``      |
|                             |                              | (``rd_data``) is not       |                                      |
|                             |                              | reset, so the check does   |                                      |
|                             |                              | not apply                  |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit against RTL, 20,000    | Modules of ``halfband``,     | Pass, no mismatch          | ``make gls GLS_UNIT=<unit>           |
| clocks                      | ``cfr_gen``, ``cfr_cordic``, |                            | NETLIST=<whole-design netlist>``     |
|                             | ``capture``, ``builder``,    |                            |                                      |
|                             | ``regfile``, ``eng_regs``    |                            |                                      |
|                             | and ``sched`` in the         |                            |                                      |
|                             | whole-design netlist         |                            |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+
| Unit reset from X           | The same eight modules       | Pass, every control output | ``make gls-reset GLS_UNIT=<unit>     |
|                             |                              | known from clock 1, the    | NETLIST=<whole-design netlist>``     |
|                             |                              | register file's handshake  |                                      |
|                             |                              | outputs and ``irq`` low    |                                      |
+-----------------------------+------------------------------+----------------------------+--------------------------------------+

The compares were repeated with seed 2. Ten of the eleven passed again.
The pulse builder taken out of the whole-design netlist failed with 1,130
mismatches, all on ``pulse_bank0`` in clocks 15,169 to 16,528, where the
entries of taps 0 and 1 differed while ``null_bank0`` was 0. The same run
passed with every register started at 0 and with another random initial
state, so the netlist follows the RTL, but under this random stimulus the
RTL marked a bank valid that held entries not written since the reset. The
stimulus is not legal traffic (``commit``, ``bank_in_use`` and
``sample_index`` are random in every clock), and whether the top level can
reach this was not examined. The known issues list it.

Each unit build took 22 to 68 s and at most 761 MB, each Icarus check 2 to
11 s. The register file's random accesses reached every path block, but
``engine_reset`` and ``swap_req`` never changed and ``path_reset`` changed
once, so the control strobes of the register file were barely exercised.
The actuator, which the whole-design netlist holds at 8 terms and whose
table contents are not reset, was not compared, and neither were the
correlation accumulator, the solver and the alignment.

The top-level flow itself was run on a copy of the RTL given as the
netlist. It passed with identical traces (61,947 DAC beats, 1,250 read and
1,223 write responses, 8,381 control changes), and with the half-band
rounding constant set to 0 in the copy it failed, with the traces first
differing at clock 126.

The whole-design builds were stopped by the memory watch or by hand. The
machine had 24 GB, shared with layout runs and other builds, and the
attempts are listed in the table below.

+-------------------------------+----------------------------------------+---------+-----------+-------------------+
| Attempt                       | Build                                  | Stopped | Resident  | Left on the       |
|                               |                                        | after   | memory    | machine           |
+===============================+========================================+=========+===========+===================+
| Top-level test, Verilog cell  | Standard testbench build on the        | 13 s    | 2,985 MB  | 883 MB            |
| models                        | netlist                                |         |           |                   |
+-------------------------------+----------------------------------------+---------+-----------+-------------------+
| Reset from X, Verilog cell    | Icarus compile of the netlist          | 12 s    | 2,917 MB  | 281 MB            |
| models                        |                                        |         |           |                   |
+-------------------------------+----------------------------------------+---------+-----------+-------------------+
| Top-level test, Liberty cell  | 29 hierarchy blocks, one file per      | 55 s    | 7,904 MB  | 1,526 MB          |
| views                         | module, no optimization; stopped in    |         |           |                   |
|                               | the first Verilator pass, before any   |         |           |                   |
|                               | block was built                        |         |           |                   |
+-------------------------------+----------------------------------------+---------+-----------+-------------------+
| Top-level test, Liberty cell  | Standard testbench build on the        | 453 s   | 12,100 MB | 1,901 MB          |
| views                         | netlist, as ``make gls`` runs it;      |         |           |                   |
|                               | stopped by hand after six minutes at   |         |           |                   |
|                               | 11.9 GB in the first Verilator pass,   |         |           |                   |
|                               | when two new layout runs needed the    |         |           |                   |
|                               | memory                                 |         |           |                   |
+-------------------------------+----------------------------------------+---------+-----------+-------------------+

The units give the cost per cell. Verilator needed 2.6 GB for the crest
stage (142,000 cells once flattened) and Icarus 158 MB for the pulse
generator (12,800 cells) and 206 MB for the half-band filter (17,800
cells), about 18 kB and 10 kB per cell, or about 50 GB and 28 GB for the
whole design. Icarus on the Liberty views, flattened and without internal
names, needed 128 MB for the pulse generator, still about 27 GB for the
whole design, so that build was not tried.
