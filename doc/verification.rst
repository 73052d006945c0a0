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
* an observation stream driver with random ``s_axis_obs_tvalid`` and data;
* an AXI4-Lite master with one write and one read in flight, address and
  data presented in either order after random delays, and random ``bready``
  and ``rready``. It takes every address from the software register map
  header and records the clock in which each write is performed and each
  read is sampled;
* a scoreboard per path and a model of the global registers.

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

The global registers and the interrupt are checked against a model of
section 5.4 of the specification. Interrupt events are taken from the
path references: an underflow or clip counter that counts, and a change of
``PATH_STATUS.DPD_BANK`` or ``PATH_STATUS.CFR_BANK``.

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
|                                   | R handshake                                   |
+-----------------------------------+-----------------------------------------------+
| ``irq``                           | OR of ``IRQ_RAW & IRQ_ENABLE``                |
+-----------------------------------+-----------------------------------------------+
| ``s_axis_obs_tready``             | 1 while ``CTRL.ENGINE_RESET`` is 0, including |
|                                   | the first clock after ``rst_n``               |
+-----------------------------------+-----------------------------------------------+
| ``obs_path_sel``                  | 0                                             |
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

``--all`` runs every test on each of its fixed seeds, prints one ``PASS``
or ``FAIL`` line per run with the figures the run measured and one line per
kind of failure, and ends with ``hld_tb: N passed, N failed``. The exit
status is 1 when any run fails. A test that needs the model fails when the
model is not built in. Every run has a cycle watchdog, and every
transaction and drain has its own, and an expired watchdog fails the run.
Setting ``HLD_TB_TRACE`` prints the AXI4-Lite and stream handshakes of
every clock on standard error.

The crest factor tests call ``dv/scripts/gen_waves.py`` and
``dv/scripts/metrics.py`` and write their waveforms and DAC records under
``build/tb/waves``. The whole ``--all`` run takes well under four minutes.

3. Test list
============

The tests are listed in the table below. The reference column gives the
section of the interface specification or the design-review case each test
covers. Tests marked "linear" also run the specification-only reference.

+-----------------------+-------------------------------------------+------------------+--------+
| Test                  | Checks                                    | Covers           | Seeds  |
+=======================+===========================================+==================+========+
| ``reg_reset``         | Reset value of every register after       | 3.1, 5.4, 5.5    | 1, 2   |
| (linear)              | ``rst_n``, again after every RW register  |                  |        |
|                       | and ``PATH_CTRL.RESET`` were written. A   |                  |        |
|                       | read and a write in the first clock after |                  |        |
|                       | ``rst_n``                                 |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``reg_access``        | Every RW field with all-ones, zero and    | 5.1, 5.2, 5.3,   | 1      |
| (linear)              | random data, reserved bits and sign       | 5.5, 8           |        |
|                       | extension. RO writes refused and          |                  |        |
|                       | unchanged, WO reads 0, WW reads refused,  |                  |        |
|                       | unmapped addresses beside every mapped    |                  |        |
|                       | block refused both ways, low address bits |                  |        |
|                       | ignored                                   |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``reg_counters``      | ``UNDERFLOW_COUNT``: clear with no event  | 5.2, 7           | 1, 2   |
| (linear)              | reads 0, one gap counts 1, a clear in the |                  |        |
|                       | clock of an event reads 1, an event one   |                  |        |
|                       | clock before the clear reads 0. Every     |                  |        |
|                       | counter clears on any write               |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``reg_irq``           | ``UNDERFLOW``, ``SWAP_DONE`` and          | 5.4, 7           | 1, 2   |
| (linear)              | ``CFR_SWITCH`` alone and together, flags  |                  |        |
|                       | set with the enable off, clears one at a  |                  |        |
|                       | time, a clear meeting an event in the     |                  |        |
|                       | same clock keeps the flag                 |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``reg_axi_random``    | 800 reads and writes with random channel  | 5.1, 7           | 1, 2   |
| (linear)              | timing during traffic. A read sampled in  |                  |        |
|                       | the clock of a write returns the old      |                  |        |
|                       | value                                     |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``latency``           | Input-to-DAC latency of every sample on   | 3.2, 3.3, DR-4   | 1, 2   |
| (linear)              | all paths, with random gaps, a            |                  |        |
|                       | 10,000-clock gap per path, two swaps and  |                  |        |
|                       | a carrier commit. Constant, equal on all  |                  |        |
|                       | paths, at most 128                        |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``flow``              | Random gaps and DAC backpressure with     | 3.2, DR-4        | 1, 2   |
| (linear)              | stalls. Every sample delivered in order,  |                  |        |
|                       | ``SAMPLE_INDEX`` less                     |                  |        |
|                       | ``UNDERFLOW_COUNT`` equals the samples    |                  |        |
|                       | accepted                                  |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``swap``              | Three swaps per path with random terms,   | 4.4, 7, DR-7     | 1, 2   |
| (linear)              | tables and boundary rules, both lanes     |                  |        |
|                       | bit-exact, ``SWAP_INDEX`` at the computed |                  |        |
|                       | boundary. A request performed in a        |                  |        |
|                       | boundary clock takes the next boundary    |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``swap_write_block``  | Second ``SWAP_REQ``, term and LUT writes  | 4.4, 7, DR-12    | 1, 2   |
| (linear)              | refused while armed and up to 15 clocks   |                  |        |
|                       | after the swap beat, accepted from 17     |                  |        |
|                       | clocks after it, ``DPD_LUT_STAGE`` always |                  |        |
|                       | accepted                                  |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``reset_rstn``        | ``rst_n`` in mid-traffic with a write     | 3.1, 5.1         | 1, 2   |
| (linear)              | holding its address and a read waiting    |                  |        |
|                       | for ``rready``. Both dropped, a read, a   |                  |        |
|                       | write and a sample on every path accepted |                  |        |
|                       | in the first clock after it               |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``reset_path``        | Path resets in mid-traffic, a read and a  | 3.1, 7           | 1, 2   |
| (linear)              | sample in the first clock after each. A   |                  |        |
|                       | path reset cancels a pending commit and   |                  |        |
|                       | keeps the active pulse bank               |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``reset_swap_armed``  | A path reset keeps an armed swap, which   | 3.1, 4.4, 7,     | 1, 2   |
| (linear)              | takes the first boundary after it. A path | DR-6             |        |
|                       | reset in the drain clears the drain and   |                  |        |
|                       | keeps the bank                            |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``isolation``         | Path 0 with a constant latency and exact  | 3.1, 3.2         | 1      |
| (linear)              | data while path 1 stalls, path 2 is reset |                  |        |
|                       | and path 3 is reloaded, swapped and       |                  |        |
|                       | committed                                 |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``obs``               | ``s_axis_obs_tready`` across engine       | 3.1, 3.4, 8      | 1      |
| (linear)              | resets, ``obs_path_sel`` 0, every engine  |                  |        |
|                       | register and window refused, mode fields  |                  |        |
|                       | OFF                                       |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``cfr_commit_rules``  | ``SWITCH_INDEX`` is the commit's          | 4.2, 7, DR-3     | 1      |
| (linear)              | ``SAMPLE_INDEX`` plus 512, second commit  |                  |        |
|                       | and shadow writes refused while pending   |                  |        |
|                       | and unchanged, null banks for no carrier, |                  |        |
|                       | ``D <= 0`` and zero weight                |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``cfr_clip``          | Full-scale burst on all paths exhausting  | 4.1, 5.4         | 1, 2   |
|                       | the pulse pool. Stage 1 pulse and clip    |                  |        |
|                       | counts equal an independent count from    |                  |        |
|                       | the input. ``CFR_CLIP`` alone and set     |                  |        |
|                       | again by clips after its clear            |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``cfr_counter_clear`` | Each pulse and clip counter cleared in    | 5.2, 7           | 1, 2   |
|                       | the middle of a burst, read when quiet    |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``cfr_disable``       | Carrier 1 disabled by a commit whose      | 4.2, 7           | 1, 2   |
|                       | switch falls inside a burst of peaks.     |                  |        |
|                       | Stage 1 counts equal the independent      |                  |        |
|                       | count                                     |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``cfr_retune``        | Retune of both carriers in 18 shadow      | 4.2, 7, DR-3     | 1, 2   |
|                       | writes and one commit during traffic with |                  |        |
|                       | peaks, ``SWITCH_INDEX``, refusals while   |                  |        |
|                       | pending, a shadow write after the switch  |                  |        |
|                       | used by the next commit only              |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``papr_evm_narrow``   | Two 40 MHz carriers (256QAM, QPSK). PAPR  | Targets, DR-8    | 1      |
|                       | at 0.01 % CCDF at most 7.5 dB, each       |                  |        |
|                       | carrier's EVM within its budget, on all   |                  |        |
|                       | four DAC outputs                          |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+
| ``papr_evm_wide``     | A 100 MHz 256QAM and a 40 MHz QPSK        | Targets, DR-8    | 1      |
|                       | carrier, same limits                      |                  |        |
+-----------------------+-------------------------------------------+------------------+--------+

Every test also compares all four paths with the model in every clock, as
section 1 describes. The crest factor tests drive 60,000 samples of the
case, one per clock with the DAC always ready and the predistortion bank
not valid, and pass the DAC record to ``metrics.py``.

4. Cover points
===============

The testbench counts the cover points below in every run. ``--all`` prints
the count of each after the last test and adds a ``coverage`` result, which
fails when any point was not reached. The table gives the test meant to
reach each point.

+-------------------------------------------------------------------+--------------------------------------+
| Cover point                                                       | Test                                 |
+===================================================================+======================================+
| Write address before data, data before address, both together     | ``reg_axi_random``                   |
+-------------------------------------------------------------------+--------------------------------------+
| Write performed with a read in progress                           | ``reg_axi_random``                   |
+-------------------------------------------------------------------+--------------------------------------+
| Read sampled in the clock of a write                              | ``reg_axi_random``                   |
+-------------------------------------------------------------------+--------------------------------------+
| ``bvalid`` or ``rvalid`` held with its ready low                  | ``reg_axi_random``, ``reset_rstn``   |
+-------------------------------------------------------------------+--------------------------------------+
| Access in the first clock after ``rst_n``                         | ``reg_reset``, ``reset_rstn``        |
+-------------------------------------------------------------------+--------------------------------------+
| Access in the first clock after a path reset                      | ``reset_path``                       |
+-------------------------------------------------------------------+--------------------------------------+
| Input slice full, DAC valid held with ``tready`` low              | ``flow``                             |
+-------------------------------------------------------------------+--------------------------------------+
| Lane 1 at full scale                                              | ``flow``, ``reg_axi_random``         |
+-------------------------------------------------------------------+--------------------------------------+
| Input gap over 10,000 clocks                                      | ``latency``                          |
+-------------------------------------------------------------------+--------------------------------------+
| Underflow in the clock of its counter clear                       | ``reg_counters``                     |
+-------------------------------------------------------------------+--------------------------------------+
| Interrupt flag clear meeting its event                            | ``reg_irq``                          |
+-------------------------------------------------------------------+--------------------------------------+
| ``SWAP_REQ`` performed in a boundary clock                        | ``swap``                             |
+-------------------------------------------------------------------+--------------------------------------+
| Inactive bank write refused while armed and in the drain          | ``swap_write_block``                 |
+-------------------------------------------------------------------+--------------------------------------+
| Path reset with a swap armed, in the drain, with a commit pending | ``reset_swap_armed``, ``reset_path`` |
+-------------------------------------------------------------------+--------------------------------------+
| Stage 1 and stage 2 pool exhausted                                | ``cfr_clip``                         |
+-------------------------------------------------------------------+--------------------------------------+
| Carrier switch inside a burst of peaks                            | ``cfr_disable``                      |
+-------------------------------------------------------------------+--------------------------------------+
| Null bank with no carrier, with ``D <= 0`` and with zero weight   | ``cfr_commit_rules``                 |
+-------------------------------------------------------------------+--------------------------------------+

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

6. Limits of the testbench
==========================

Counter saturation at 0xFFFFFFFF is not reached. The engine interrupt
sources cannot be raised in this release and only their enables are
checked. The stage 2 counts and the clock in which a pulse or clip counter
counts are checked against the model alone, and the independent count
covers stage 1. Peak cancellation arithmetic is checked against the model
only, because the linear reference does not implement it.
