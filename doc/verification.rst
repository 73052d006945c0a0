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

The capture start may fall anywhere the switch window of section 6.2
allows, so the model takes it from the design. In every slot with a
capture, the harness reads ``CAPTURE_INDEX`` of that path 8,000 clocks into
the slot and passes the value to the model, which checks it against the
window and then captures from that beat. Any inconsistency the model finds
fails the test.

The engine status registers and counters (``JOB_STATUS``, ``LAST_NMSE``,
``CAPTURE_INDEX``, ``ENG_STATUS``, ``MIN_SLACK``, ``GAIN_REF``,
``FAULT_COUNT``, ``MISS_COUNT`` and ``COMPLETE_COUNT``) may change at any
clock of the slot in which their work ends. A read of one of them is
therefore compared after the model has processed the next slot boundary,
and it passes when the design returns the model's value at the read or the
model's value at the end of that slot. A read sampled in the first 8 clocks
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
|                                   | rises                                         |
+-----------------------------------+-----------------------------------------------+
| Engine status registers and       | Model value at the read or at the end of the  |
| counters                          | slot, compared after the slot boundary        |
+-----------------------------------+-----------------------------------------------+
| ``irq``                           | OR of ``IRQ_RAW & IRQ_ENABLE``                |
+-----------------------------------+-----------------------------------------------+
| ``s_axis_obs_tready``             | 1 while ``CTRL.ENGINE_RESET`` is 0, including |
|                                   | the first clock after ``rst_n``               |
+-----------------------------------+-----------------------------------------------+
| ``obs_path_sel``                  | Engine reference from the ninth clock of a    |
|                                   | slot on. In the first 8 clocks either the     |
|                                   | position before the slot or the new one       |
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
limited to ``RUN_TIMEOUT`` seconds (600 by default). The outputs are joined
in list order into one ``hld_tb`` result, with the cover counts summed and
the coverage result added. A process that times out or ends without its
closing line counts as a failed run with a ``FAIL`` line of its own. The
whole suite is planned for about ten minutes on eight processes, of which
the refresh test takes about three. A test that needs the model fails when the
model is not built in. Every run has a cycle watchdog, and every
transaction and drain has its own, and an expired watchdog fails the run.
Setting ``HLD_TB_TRACE`` prints the AXI4-Lite and stream handshakes of
every clock on standard error.

The crest factor tests call ``dv/scripts/gen_waves.py`` and
``dv/scripts/metrics.py`` and write their waveforms and DAC records under
``build/tb/waves``. The engine tests write their solver dumps under
``build/tb/eng``. ``HLD_TB_BUILD`` moves the build folder of ``build.sh``
and of the test script, and with it these outputs.

The engine tests use the PA models of ``hld_pa_model.h`` and a periodic
multitone of 8,192 samples at 368.64 MS/s with tones up to 36 MHz, driven
on every clock with the DAC always ready. ACLR is the worse of the two
adjacent 80 MHz channels against the main channel, from a Welch estimate
with a Hann window of 4,096 points on the PA output at 737.28 MS/s. The
output NMSE is the residual of the PA output after the best five-tap
linear fit of the actuator input. Basis entry ``j`` is term ``j/4`` at
power ``j mod 4``. Most engine tests use 4 basis functions (term 0, powers
0 to 3), the linearization and solver tests use 8 (terms 0 and 1), the
random test 1 to 8 and the refresh test 32.

``ENG_LAMBDA`` is 0 in every engine test except two. The solver test runs
its second seed at 200. The refresh test uses 64, which adds 2^-10 of the
unit diagonal. At 32 basis functions the delayed high powers are nearly
collinear and a Cholesky pivot can fall to the rounding level of the 2^30
scale, which the solver reports as a fault. With the ridge every pivot stays
at least 2^20 LSB above that level, while the coefficients shrink by about
0.1 %, far below the linearization targets.

Every engine test sets ``ENG_SLOT_LEN`` to the work of a dispatch slot at
its basis count (section 5.6 of the interface specification) plus 10 % and
2,000 clocks, rounded up to 1,000 clocks, because the work figures are
approximate. The refresh test keeps the default slot, and the overrun case
uses a 2,000-clock slot on purpose. The slot lengths are given in the table
below. Setting ``HLD_TB_ENG_SLOT`` replaces them, to find the slot that the
design needs.

+----------------------+--------------------+
| Basis functions      | ``ENG_SLOT_LEN``   |
+======================+====================+
| 1                    | 25,000             |
+----------------------+--------------------+
| 4                    | 38,000             |
+----------------------+--------------------+
| 8                    | 55,000             |
+----------------------+--------------------+
| 32 (refresh test)    | 180,000            |
+----------------------+--------------------+

3. Test list
============

The tests are listed in the table below. The reference column gives the
section of the interface specification or the design-review case each test
covers. Tests marked "linear" also run the specification-only reference.

+-----------------------------+-------------------------------------------+------------------+--------+
| Test                        | Checks                                    | Covers           | Seeds  |
+=============================+===========================================+==================+========+
| ``reg_reset``               | Reset value of every register after       | 3.1, 5.4, 5.5    | 1, 2   |
| (linear)                    | ``rst_n``, again after every RW register  |                  |        |
|                             | and ``PATH_CTRL.RESET`` were written. A   |                  |        |
|                             | read and a write in the first clock after |                  |        |
|                             | ``rst_n``                                 |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``reg_access``              | Every RW field with all-ones, zero and    | 5.1, 5.2, 5.3,   | 1      |
| (linear)                    | random data, reserved bits and sign       | 5.5, 8           |        |
|                             | extension. RO writes refused and          |                  |        |
|                             | unchanged, WO reads 0, WW reads refused,  |                  |        |
|                             | unmapped addresses beside every mapped    |                  |        |
|                             | block refused both ways, low address bits |                  |        |
|                             | ignored                                   |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``reg_counters``            | ``UNDERFLOW_COUNT``: clear with no event  | 5.2, 7           | 1, 2   |
| (linear)                    | reads 0, one gap counts 1, a clear in the |                  |        |
|                             | clock of an event reads 1, an event one   |                  |        |
|                             | clock before the clear reads 0. Every     |                  |        |
|                             | counter clears on any write               |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``reg_irq``                 | ``UNDERFLOW``, ``SWAP_DONE`` and          | 5.4, 7           | 1, 2   |
| (linear)                    | ``CFR_SWITCH`` alone and together, flags  |                  |        |
|                             | set with the enable off, clears one at a  |                  |        |
|                             | time, a clear meeting an event in the     |                  |        |
|                             | same clock keeps the flag                 |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``reg_axi_random``          | 800 reads and writes with random channel  | 5.1, 7           | 1, 2   |
| (linear)                    | timing during traffic. A read sampled in  |                  |        |
|                             | the clock of a write returns the old      |                  |        |
|                             | value                                     |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``latency``                 | Input-to-DAC latency of every sample on   | 3.2, 3.3, DR-4   | 1, 2   |
| (linear)                    | all paths, with random gaps, a            |                  |        |
|                             | 10,000-clock gap per path, two swaps and  |                  |        |
|                             | a carrier commit. Constant, equal on all  |                  |        |
|                             | paths, at most 128                        |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``flow``                    | Random gaps and DAC backpressure with     | 3.2, DR-4        | 1, 2   |
| (linear)                    | stalls. Every sample delivered in order,  |                  |        |
|                             | ``SAMPLE_INDEX`` less                     |                  |        |
|                             | ``UNDERFLOW_COUNT`` equals the samples    |                  |        |
|                             | accepted                                  |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``swap``                    | Three swaps per path with random terms,   | 4.4, 7, DR-7     | 1, 2   |
| (linear)                    | tables and boundary rules, both lanes     |                  |        |
|                             | bit-exact, ``SWAP_INDEX`` at the computed |                  |        |
|                             | boundary. A request performed in a        |                  |        |
|                             | boundary clock takes the next boundary    |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``swap_write_block``        | Second ``SWAP_REQ``, term and LUT writes  | 4.4, 7, DR-12    | 1, 2   |
| (linear)                    | refused while armed and up to 15 clocks   |                  |        |
|                             | after the swap beat, accepted from 17     |                  |        |
|                             | clocks after it, ``DPD_LUT_STAGE`` always |                  |        |
|                             | accepted                                  |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``reset_rstn``              | ``rst_n`` in mid-traffic with a write     | 3.1, 5.1         | 1, 2   |
| (linear)                    | holding its address and a read waiting    |                  |        |
|                             | for ``rready``. Both dropped, a read, a   |                  |        |
|                             | write and a sample on every path accepted |                  |        |
|                             | in the first clock after it               |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``reset_path``              | Path resets in mid-traffic, a read and a  | 3.1, 7           | 1, 2   |
| (linear)                    | sample in the first clock after each. A   |                  |        |
|                             | path reset cancels a pending commit and   |                  |        |
|                             | keeps the active pulse bank               |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``reset_swap_armed``        | A path reset keeps an armed swap, which   | 3.1, 4.4, 7,     | 1, 2   |
| (linear)                    | takes the first boundary after it. A path | DR-6             |        |
|                             | reset in the drain clears the drain and   |                  |        |
|                             | keeps the bank                            |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``isolation``               | Path 0 with a constant latency and exact  | 3.1, 3.2         | 1      |
| (linear)                    | data while path 1 stalls, path 2 is reset |                  |        |
|                             | and path 3 is reloaded, swapped and       |                  |        |
|                             | committed                                 |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``obs``                     | ``s_axis_obs_tready`` across engine       | 3.1, 3.4, 6.1    | 1      |
| (linear)                    | resets, ``obs_path_sel`` 0 with every     |                  |        |
|                             | path OFF, ``ENG_SLOT_INDEX`` restarted by |                  |        |
|                             | the engine reset, every engine register   |                  |        |
|                             | at its reset value, mode fields OFF       |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``cfr_commit_rules``        | ``SWITCH_INDEX`` is the commit's          | 4.2, 7, DR-3     | 1      |
| (linear)                    | ``SAMPLE_INDEX`` plus 512, second commit  |                  |        |
|                             | and shadow writes refused while pending   |                  |        |
|                             | and unchanged, null banks for no carrier, |                  |        |
|                             | ``D <= 0`` and zero weight                |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``cfr_clip``                | Full-scale burst on all paths exhausting  | 4.1, 5.4         | 1, 2   |
|                             | the pulse pool. Stage 1 pulse and clip    |                  |        |
|                             | counts equal an independent count from    |                  |        |
|                             | the input. ``CFR_CLIP`` alone and set     |                  |        |
|                             | again by clips after its clear            |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``cfr_counter_clear``       | Each pulse and clip counter cleared in    | 5.2, 7           | 1, 2   |
|                             | the middle of a burst, read when quiet    |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``cfr_disable``             | Carrier 1 disabled by a commit whose      | 4.2, 7           | 1, 2   |
|                             | switch falls inside a burst of peaks.     |                  |        |
|                             | Stage 1 counts equal the independent      |                  |        |
|                             | count                                     |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``cfr_retune``              | Retune of both carriers in 18 shadow      | 4.2, 7, DR-3     | 1, 2   |
|                             | writes and one commit during traffic with |                  |        |
|                             | peaks, ``SWITCH_INDEX``, refusals while   |                  |        |
|                             | pending, a shadow write after the switch  |                  |        |
|                             | used by the next commit only              |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``papr_evm_narrow``         | Two 40 MHz carriers (256QAM, QPSK). PAPR  | Targets, DR-8    | 1      |
|                             | at 0.01 % CCDF at most 7.5 dB, each       |                  |        |
|                             | carrier's EVM within its budget, on all   |                  |        |
|                             | four DAC outputs                          |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``papr_evm_wide``           | A 100 MHz 256QAM and a 40 MHz QPSK        | Targets, DR-8    | 1      |
|                             | carrier, same limits                      |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_regs``                | Every engine RW field with all-ones, zero | 5.2, 5.6, 5.7    | 1      |
| (linear)                    | and random data inside its stated range,  |                  |        |
|                             | RO registers and windows refuse writes,   |                  |        |
|                             | windows read OKAY, counters clear,        |                  |        |
|                             | coefficient store in OFF and in the       |                  |        |
|                             | engine reset                              |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_refresh``             | Four healthy paths in ADAPT, 32 basis     | Targets, 6.1     | 1      |
|                             | functions, ``ENG_LAMBDA`` 64, default     |                  |        |
|                             | slot. Every interval                      |                  |        |
|                             | between consecutive swaps of a path       |                  |        |
|                             | (``SWAP_INDEX``) at most 737,280 clocks   |                  |        |
|                             | (2 ms), no miss, no fault                 |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_linearization``       | Four paths in ADAPT on the GMP PAs. ACLR  | Targets          | 1      |
|                             | of each PA output improved by at least    |                  |        |
|                             | 15 dB over the unpredistorted output, and |                  |        |
|                             | the output NMSE at most 1 dB above that   |                  |        |
|                             | of ``HldEngineDouble`` run for the same   |                  |        |
|                             | number of captures on the same signal     |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_lstsq``               | First solved candidate. The normal        | 6.4, 6.5         | 1, 2   |
|                             | equations and ``cn`` read through the     |                  |        |
|                             | windows, checked by ``check_lstsq.py``    |                  |        |
|                             | against ``numpy.linalg.lstsq``, with      |                  |        |
|                             | ``ENG_LAMBDA`` 0 and 200                  |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_isolation``           | Path 2 loses its feedback, saturates and  | 6.6, targets     | 1      |
|                             | changes PA. Against a second run without  |                  |        |
|                             | the faults, every DAC beat, swap and      |                  |        |
|                             | capture instant of the other paths is     |                  |        |
|                             | unchanged and none misses a deadline      |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_late_swap``           | Path 1 swap delayed by a boundary period  | 6.1, DR-13       | 1      |
|                             | of 200,000 beats. Other paths bit-exact   |                  |        |
|                             | against a run without the delay, the late |                  |        |
|                             | completion counted as a miss, the next    |                  |        |
|                             | release dropped                           |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_settle``              | Switch transient inside ``ENG_SETTLE``    | 6.2              | 1      |
|                             | with ``tvalid`` gaps: commits. Transient  |                  |        |
|                             | longer than the settle count: worse NMSE  |                  |        |
|                             | or faults                                 |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_feedback_faults``     | Feedback vanishing, saturating and a      | 6.2, 6.3, 6.7    | 1      |
|                             | missing beat in mid-capture, correlation  |                  |        |
|                             | below ``ENG_CORR_MIN``: outcomes 4, 5, 4, |                  |        |
|                             | 6, then a commit                          |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_swap_capture``        | MONITOR path, ``SWAP_REQ`` performed from | 6.2, 7           | 1      |
|                             | 3 clocks before to 2 after the capture    |                  |        |
|                             | start, aimed at the start of the first    |                  |        |
|                             | capture, which lies within ``ENG_SETTLE`` |                  |        |
|                             | plus 0 to 7 clocks of its slot. The swap  |                  |        |
|                             | beat never falls inside the capture       |                  |        |
|                             | window                                    |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_miss_overrun``        | Negative slack (dropped, ``MIN_SLACK``    | 6.1, 6.7         | 1      |
|                             | -1), a period of one slot (dropped        |                  |        |
|                             | releases), a 2,000-clock slot (overrun)   |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_rollback_quarantine`` | Ceiling at -128 dB: rollbacks. Lost       | 6.6, 6.7         | 1      |
|                             | feedback: quarantine after three faults,  |                  |        |
|                             | no jobs in quarantine, jobs again after   |                  |        |
|                             | ``QUARANTINE_CLEAR``                      |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_load_step``           | Input raised by 4 dB after convergence.   | DR-1             | 1      |
|                             | Commits follow, no quarantine             |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_low_bins``            | Captures below bin 42: commits, no        | DR-2             | 1      |
|                             | conversion fault                          |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_mode_during_load``    | MODE OFF written in a solve slot. MODE    | 6.8, DR-5        | 1      |
|                             | stays ADAPT until the swap took effect    |                  |        |
|                             | and changes at a later slot boundary      |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_swap_armed``    | Path reset while the engine swap waits    | 3.1, 7, DR-6     | 1      |
|                             | for its boundary. The swap survives and   |                  |        |
|                             | the job completes without a miss          |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_boundary_period``     | Boundary moved five slots away in a       | 6.1, DR-7        | 1      |
|                             | dispatch slot after its capture, so the   |                  |        |
|                             | swap of a commit or of a rollback waits   |                  |        |
|                             | past the deadline. Miss counted and       |                  |        |
|                             | raised                                    |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_gain_creep``          | Seven refreshes with ``GAIN_REF`` fixed.  | 6.3, DR-9        | 1      |
|                             | Linear gain of the PA output within       |                  |        |
|                             | 0.5 dB from the third refresh on          |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_bad_candidate``       | Feedback saturates with a candidate       | 6.6, DR-10       | 1      |
|                             | applied: saturation outcome, swap back,   |                  |        |
|                             | quarantine with no swap armed             |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_low_then_full``       | Low traffic for several refreshes, then   | DR-11            | 1      |
|                             | full traffic: commits, no conversion      |                  |        |
|                             | fault, no quarantine                      |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_write_block``         | Engine swap armed: term, LUT, SWAP_REQ    | 4.4, 6.8, DR-12  | 1      |
|                             | and store writes refused, MODE stays      |                  |        |
|                             | ADAPT, all accepted in OFF after the      |                  |        |
|                             | drain                                     |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_no_signal``           | Zero-valued traffic: no-signal outcomes,  | 6.2, DR-14       | 1      |
|                             | no fault, commits when traffic returns    |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_monitor``             | All paths MONITOR with ``GAIN_REF`` at    | 6.2, 6.6, 6.8    | 1      |
|                             | 0x8000: jobs complete, NMSE reported, no  |                  |        |
|                             | bank swapped, each capture starting       |                  |        |
|                             | ``ENG_SETTLE`` clocks after the switch    |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_engine``        | Engine reset in a capture and in a solve  | 3.1, 6.1         | 1      |
|                             | slot, a read in the first clock after     |                  |        |
|                             | each and a write right behind the         |                  |        |
|                             | release, configuration kept, jobs resume  |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_reset_rstn``          | ``rst_n`` in a capture, a read and a      | 3.1              | 1      |
|                             | write in the first clock after it, engine |                  |        |
|                             | registers at reset, no bank valid         |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+
| ``eng_random``              | Random basis count, level, modes,         | 6                | 1, 2   |
|                             | periods, deadlines, phases and faults per |                  |        |
|                             | slot. Counters never fall, no job in      |                  |        |
|                             | quarantine. ``ENG_STATUS`` is polled      |                  |        |
|                             | every 200 clocks and its busy stretches   |                  |        |
|                             | are reported per slot                     |                  |        |
+-----------------------------+-------------------------------------------+------------------+--------+

Every test also compares all four paths with the model in every clock, as
section 1 describes. Every engine test also checks that ``obs_path_sel``
changes only in the first 8 clocks of a slot and that ``ENG_SLOT_INDEX``
follows the slot count from the engine reset. The crest factor tests drive 60,000 samples of the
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

The figures below were measured by ``make coverage`` with ``JOBS=4`` on a
machine shared with other builds (load average 15 to 20 on 8 cores). The
suite took 62 minutes, of which the instrumented ``hld_tb`` build took 6.
In that run four engine tests (``eng_refresh``, ``eng_linearization``,
``eng_isolation`` and ``eng_rollback_quarantine``) were stopped by the run
limit of 600 s and wrote no counts, so the figures are a lower bound and the
target failed on these runs. The limit of the coverage run has since been
raised to 1,200 s (``RUN_TIMEOUT``), which has not yet been measured in a
full run. Run alone with coverage afterwards, the four tests took between
182 s and 411 s, ``eng_linearization`` failed as listed in the known issues,
and their counts added no point to the figures. The figures per unit folder are given in the table below, and
those per file in ``build/coverage/report.txt``.

+-----------------+--------------------------+--------------------------+
| Unit folder     | Line points hit          | Branch points hit        |
+=================+==========================+==========================+
| ``rtl/common``  | 14 of 14 (100.0 %)       | 26 of 26 (100.0 %)       |
+-----------------+--------------------------+--------------------------+
| ``rtl/engine``  | 1,120 of 1,126 (99.5 %)  | 800 of 814 (98.3 %)      |
+-----------------+--------------------------+--------------------------+
| ``rtl/regs``    | 109 of 109 (100.0 %)     | 70 of 70 (100.0 %)       |
+-----------------+--------------------------+--------------------------+
| ``rtl/top``     | none                     | 14 of 14 (100.0 %)       |
+-----------------+--------------------------+--------------------------+
| ``rtl/tx``      | 410 of 410 (100.0 %)     | 252 of 252 (100.0 %)     |
+-----------------+--------------------------+--------------------------+
| Total           | 1,653 of 1,659 (99.6 %)  | 1,162 of 1,176 (98.8 %)  |
+-----------------+--------------------------+--------------------------+

Eight points were excluded, all case defaults of the kinds above. The 20
points missed in that run are listed in the table below.

+--------------------------------------+--------+--------------------------------------+
| File                                 | Points | Condition not reached                |
+======================================+========+======================================+
| ``hld_eng_sched.v``,                 | 10     | Scheduler corner cases. The          |
| ``hld_eng_sched_path.v``,            |        | scheduler is being changed, so these |
| ``hld_eng_sched_release.v``,         |        | are left until it settles            |
| ``hld_eng_sched_store.v``            |        |                                      |
+--------------------------------------+--------+--------------------------------------+
| ``hld_eng_align.v``,                 | 4      | Alignment corner cases, among them   |
| ``hld_eng_align_log.v``              |        | the logarithm of zero. The alignment |
|                                      |        | unit is being changed as well        |
+--------------------------------------+--------+--------------------------------------+
| ``hld_fd_table.v``                   | 3      | Fractional delays 1, 4 and 31 of 32  |
|                                      |        | never estimated                      |
+--------------------------------------+--------+--------------------------------------+
| ``hld_eng_regs.v``                   | 1      | A store read answered after it timed |
|                                      |        | out, which needs the store port busy |
|                                      |        | for 58 clocks                        |
+--------------------------------------+--------+--------------------------------------+
| ``hld_eng_solver.v``                 | 2      | A zero coefficient shifted left by   |
|                                      |        | more than 23, and a substitution     |
|                                      |        | numerator past its width. Directed   |
|                                      |        | solver cases with a zero target and  |
|                                      |        | a small pivot did not reach either   |
+--------------------------------------+--------+--------------------------------------+

In the same run the cover property ``hld_engine_chk.c_swap_req_at_capture_start``
was missed while the harness counted its point three times, because the
property took the capture unit's start strobe for the capture start. It now
takes the clock in which the capture window opens, and a separate
instrumented run of ``eng_swap_capture`` reached it twice. Every other cover
property and every harness cover point was reached.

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
| Path reset and engine reset       | The reset is the register value, so the       |
|                                   | outputs are low from the clock after the      |
|                                   | write that sets it                            |
+-----------------------------------+-----------------------------------------------+
| Interrupt flag after its event    | Set in the clock of the event or one clock    |
|                                   | later. Both are accepted                      |
+-----------------------------------+-----------------------------------------------+
| Swap drain                        | Writes performed up to 15 clocks after the    |
|                                   | swap beat must be refused and from 17 clocks  |
|                                   | on accepted. The model decides the clock in   |
|                                   | between                                       |
+-----------------------------------+-----------------------------------------------+
| ``DPD_LUT_STAGE`` read-back       | Zero-extended 18 bits, because the field is   |
|                                   | not marked signed                             |
+-----------------------------------+-----------------------------------------------+
| ``SWAP_REQ`` or ``CFR_COMMIT``    | Accepted with OKAY and no effect              |
| written with bit 0 clear          |                                               |
+-----------------------------------+-----------------------------------------------+
| Signed engine fields              | ``ENG_NMSE_CEILING``, ``LAST_NMSE``,          |
|                                   | ``MIN_SLACK``, the coefficient store and the  |
|                                   | vector windows may read sign-extended or as   |
|                                   | the bare field. Both are accepted             |
+-----------------------------------+-----------------------------------------------+
| Values beyond a stated range      | ``ENG_SETTLE`` and ``ENG_OBS_OFFSET`` above   |
|                                   | 2048, ``ENG_NUM_BASIS`` above 32, ``MODE`` 3  |
|                                   | and ``ENG_SLOT_LEN`` 0 are never written      |
+-----------------------------------+-----------------------------------------------+
| Capture start after the switch    | With every observed beat valid, the capture   |
|                                   | starts ``ENG_SETTLE`` clocks after the clock  |
|                                   | in which ``obs_path_sel`` shows the new path  |
+-----------------------------------+-----------------------------------------------+
| Engine status in the first clocks | A read sampled in the first 8 clocks of a     |
| of a slot                         | slot belongs to the slot that just ended, as  |
|                                   | the boundary steps take these clocks          |
+-----------------------------------+-----------------------------------------------+
| Coefficient store after ``rst_n`` | Not defined until written. Any value is       |
|                                   | accepted                                      |
+-----------------------------------+-----------------------------------------------+
| Feedback power floor              | Tests at low drive lower                      |
|                                   | ``ENG_OBS_POWER_MIN`` to 0x20, because the    |
|                                   | reset value needs an observed RMS of about    |
|                                   | 4,096, above the transmit floor of            |
|                                   | ``ENG_TX_POWER_MIN``                          |
+-----------------------------------+-----------------------------------------------+

6. Limits of the testbench
==========================

Counter saturation at 0xFFFFFFFF is not reached. The engine interrupt
flags are checked against the engine model only. The stage 2 counts and the clock in which a pulse or clip counter
counts are checked against the model alone, and the independent count
covers stage 1. Peak cancellation arithmetic is checked against the model
only, because the linear reference does not implement it. The engine
arithmetic is checked against the fixed-point engine model, and
independently only through the solver check, the targets and the
scenario outcomes of each engine test.
