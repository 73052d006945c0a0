.. ===========================================================================
.. synthesis.rst : Headland-DFE synthesis results on ASAP7
.. ===========================================================================

==================================
Headland-DFE Synthesis on ASAP7
==================================

1. Set-up
=========

The design is synthesized by the synthesis step of the OpenROAD flow on the
ASAP7 PDK (RVT cells), with the settings of ``syn/config.mk`` and the
constraints of ``syn/constraints.sdc``. Yosys reads the RTL through its
slang front end with ``HLD_ASAP7_MACROS`` defined, so every predistortion
table copy is placed in a ``fakeregfile_128x64`` macro and every engine
buffer in a ``fakeram7_2048x39`` macro. Every unit is kept as its own module,
and instances with the same parameters share one module, so each unit is
mapped once (one transmit path module for the four paths, one generator
module for the sixteen pulse generators of a path).

The main settings are given in the table below.

+------------------------+---------------------------------------------------+
| Setting                | Value                                             |
+========================+===================================================+
| Clock                  | 2712 ps (368.64 MHz), ideal                       |
+------------------------+---------------------------------------------------+
| Input and output delay | 1085 ps maximum (40 % of the period), 40 ps and   |
|                        | -20 ps minimum                                    |
+------------------------+---------------------------------------------------+
| Timing corner          | WC (SS libraries)                                 |
+------------------------+---------------------------------------------------+
| Wires                  | None, the netlist is not yet placed               |
+------------------------+---------------------------------------------------+
| Memory limit           | 8192 bits, the size of the builder's cosine and   |
|                        | sine table, which Yosys reads as a ROM            |
+------------------------+---------------------------------------------------+

The whole design (``hld_dfe_top``) is synthesized in one run by
``make synth``. Section 3 and the whole-design figures of section 2 were
measured by ``make synth`` on this release's RTL. The run took 68 minutes
on the 8-core machine beside several layouts, with 2.3 GB of memory in the
Yosys step and over 7 GB in the timing report on the flattened netlist. ``make synth`` fails when the Yosys log reports an
undriven net. ``HLD_TOP`` still selects a unit for a shorter run.

Timing is checked by OpenSTA on the synthesized netlist. The paths from
``rst_n`` are left out, because the reset nets are not yet buffered before
placement.

2. Cells and area
=================

The cells and area of the whole design and of its units are given in the
table below, measured by ``make synth`` on an earlier RTL, before the
logic of the structural modules moved into units of its own (section 4.2).
On this release's RTL ``make synth`` gives 2,773,046 cells, 386,619.5 um^2
and a worst setup slack of 883.8 ps. A unit's
figure includes its submodules and macros (275.2 um^2 for each table macro,
3,368 um^2 for each engine buffer macro), counted from the per-module
statistics of the run. The design totals 2,785,224 cells and 387,459.4 um^2.

+--------------------------------------------+-----------+-------------+
| Unit                                       | Cells     | Area (um^2) |
+============================================+===========+=============+
| Whole design (``hld_dfe_top``)             | 2,785,224 | 387,459.4   |
+--------------------------------------------+-----------+-------------+
| Four transmit paths                        | 1,982,060 | 265,821.5   |
+--------------------------------------------+-----------+-------------+
| One transmit path (``hld_tx_path``)        | 495,515   | 66,455.4    |
+--------------------------------------------+-----------+-------------+
| CFR stage, each of two                     | 138,609   | 17,158.4    |
+--------------------------------------------+-----------+-------------+
| Pulse generator, each of 8 per stage       | 12,874    | 1,546.1     |
+--------------------------------------------+-----------+-------------+
| CORDIC, one per stage                      | 16,694    | 1,961.8     |
+--------------------------------------------+-----------+-------------+
| Pulse pool, one per stage                  | 7,274     | 978.1       |
+--------------------------------------------+-----------+-------------+
| Pulse builder                              | 31,171    | 4,361.9     |
+--------------------------------------------+-----------+-------------+
| Half-band interpolator                     | 17,783    | 2,247.6     |
+--------------------------------------------+-----------+-------------+
| DPD actuator, with 16 table macros         | 167,790   | 25,280.6    |
+--------------------------------------------+-----------+-------------+
| Complex multiplier, each of 16             | 8,593     | 1,048.4     |
+--------------------------------------------+-----------+-------------+
| Input and output slices                    | 800       | 131.2       |
+--------------------------------------------+-----------+-------------+
| Adaptation engine (``hld_engine``), with   | 769,613   | 117,255.4   |
| five buffer macros                         |           |             |
+--------------------------------------------+-----------+-------------+
| Alignment                                  | 224,018   | 27,714.1    |
+--------------------------------------------+-----------+-------------+
| Lag correlator of the alignment            | 136,411   | 16,794.7    |
+--------------------------------------------+-----------+-------------+
| Capture                                    | 18,114    | 2,251.4     |
+--------------------------------------------+-----------+-------------+
| Correlation accumulator, with the          | 368,123   | 46,998.6    |
| normal-equation macro                      |           |             |
+--------------------------------------------+-----------+-------------+
| Basis generators (32)                      | 152,096   | 17,121.4    |
+--------------------------------------------+-----------+-------------+
| Multiply-accumulators (16)                 | 163,392   | 19,899.0    |
+--------------------------------------------+-----------+-------------+
| Solver                                     | 104,721   | 16,264.6    |
+--------------------------------------------+-----------+-------------+
| Scheduler and coefficient store            | 42,098    | 8,919.0     |
+--------------------------------------------+-----------+-------------+
| Engine registers, with the per-job         | 11,010    | 1,497.0     |
| configuration                              |           |             |
+--------------------------------------------+-----------+-------------+
| Four capture buffer macros                 | 160       | 13,472.3    |
+--------------------------------------------+-----------+-------------+
| Register file (``hld_regfile``)            | 33,063    | 4,334.1     |
+--------------------------------------------+-----------+-------------+

The 16 pulse generators take 42 % of a transmit path's cells and the 16
complex multipliers of the actuator 28 %. A generator's area is mostly its
four 20 x 18 bit real products. Forming the complex product with three
multipliers and pre-adders instead of four would remove about a quarter of
the product area. It changes the rounding of every generator and has not
been made.

3. Timing
=========

No setup path fails at the WC corner before placement. The worst setup
slack of the whole design is 883.8 ps, and the total negative slack is 0,
measured by ``make synth`` on this release's RTL. The worst setup slack of
each instance is given in the table below (report ``synth_unit_slack.rpt``).
Each row holds the endpoints inside the instance and not inside an instance
listed below it, and the four paths share their rows.

+----------------------------------------------------------+--------------+
| Instance (endpoints inside it)                           | Worst slack  |
|                                                          | (ps)         |
+==========================================================+==============+
| ``g_path[*].u_tx_path/u_builder``                        | 1571.2       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_builder/u_divider0``             | 1961.4       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_builder/u_divider1``             | 1961.4       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_builder/u_pipe``                 | 1326.4       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr1``                           | 1430.7       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr1/g_gen[*].u_gen``            | 1248.2       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr1/u_cordic``                  | 1270.2       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr1/u_pool``                    | 1296.0       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr2``                           | 1430.7       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr2/g_gen[*].u_gen``            | 1248.2       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr2/u_cordic``                  | 1270.2       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_cfr2/u_pool``                    | 1296.0       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_control``                        | 2110.6       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd``                            | 1209.8       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/g_term[*].u_cmul0``          | 947.4        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/g_term[*].u_cmul1``          | 947.4        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/g_term[*].u_lut0``           | 1105.2       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/g_term[*].u_lut1``           | 1105.2       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/u_isqrt0``                   | 883.8        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/u_isqrt1``                   | 883.8        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/u_sum_i0``                   | 943.9        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/u_sum_i1``                   | 943.9        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/u_sum_q0``                   | 943.9        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_dpd/u_sum_q1``                   | 943.9        |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_halfband``                       | 1390.8       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_in_slice``                       | 1366.6       |
+----------------------------------------------------------+--------------+
| ``g_path[*].u_tx_path/u_out_slice``                      | 1405.9       |
+----------------------------------------------------------+--------------+
| Top-level outputs                                        | 1383.0       |
+----------------------------------------------------------+--------------+
| ``u_engine/g_buf[*].u_ram``                              | 2220.0       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_buffer``                            | 1733.8       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_divider``                           | 1533.3       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_error``                             | 1126.3       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_filter``                            | 1163.1       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_gain``                              | 1595.9       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_hold``                              | 1768.5       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_lag``                               | 941.5        |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_log_error``                         | 1912.3       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_log_tx``                            | 1912.3       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_mul``                               | 2050.1       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_peak``                              | 1557.8       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_align/u_seq``                               | 1493.5       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_capture``                                   | 1575.7       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_capture/u_obs_seg``                         | 1267.7       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_capture/u_tx_seg``                          | 1317.9       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_control``                                   | 1836.6       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_corr/g_mac[*].u_left``                      | 1533.7       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_corr/g_mac[*].u_mac``                       | 1141.0       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_corr/g_mac[*].u_right``                     | 1533.7       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_corr/u_control``                            | 1778.4       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_corr/u_ne``                                 | 1884.6       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_corr/u_stream``                             | 1473.6       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_corr/u_target``                             | 1229.2       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_regs``                                      | 1826.1       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_regs/g_count[*].u_counter``                 | 2042.7       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_regs/u_job``                                | 1876.4       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_regs/u_window``                             | 1628.6       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_sched``                                     | 1663.1       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_sched/g_path[*].u_path``                    | 1447.8       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_sched/u_store``                             | 1570.6       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_solver/u_control``                          | 1757.9       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_solver/u_conv``                             | 1165.3       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_solver/u_datapath``                         | 1010.5       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_solver/u_front``                            | 917.1        |
+----------------------------------------------------------+--------------+
| ``u_engine/u_solver/u_ram``                              | 1286.2       |
+----------------------------------------------------------+--------------+
| ``u_engine/u_solver/u_reader``                           | 1984.8       |
+----------------------------------------------------------+--------------+
| ``u_regfile``                                            | 1694.1       |
+----------------------------------------------------------+--------------+
| ``u_regfile/g_path[*].u_path_regs``                      | 1730.8       |
+----------------------------------------------------------+--------------+
| ``u_regfile/g_path[*].u_path_regs/g_count[*].u_counter`` | 1660.8       |
+----------------------------------------------------------+--------------+
| ``u_regfile/u_axil_slave``                               | 1474.7       |
+----------------------------------------------------------+--------------+

The worst path of the design (883.8 ps) is in the actuator's magnitude
root of each transmit path, from the square sum to the first root bit. The
next are the complex multipliers and the term sums of the actuator (947.4
and 943.9 ps), the lag correlator of the alignment (941.5 ps) and the
solver's front end (917.1 ps). Before placement the buffer trees are the
ones Yosys builds inside each module, so these are left to the buffering of
placement. The worst path of each unit is written to ``synth_unit_paths.rpt``.

Before clock tree synthesis one hold check fails, by 1.0 ps, at the write
enable of the normal-equation macro, which its store now drives straight
from a register. Hold is repaired after clock tree synthesis, and the
laid-out ``corr_ne`` unit meets hold after routing (section 4.3). The next
smallest hold slack is 13.0 ps, at the write data pins of the same macro.

4. Layout
=========

4.1 Flow
--------

``make pnr`` lays out the design unit by unit with the stock OpenROAD flow
on ASAP7 (floorplan, placement, clock tree synthesis, global and detailed
routing, final extraction), with the same ``syn/config.mk`` and
``syn/constraints.sdc`` as synthesis. ``HLD_TOP`` selects the unit's module
and ``syn/pnr_units.mk`` lists the units with their size defines; each run
works on a copy of ``rtl``, ``syn`` and ``scripts`` in
``build/pnr/<unit>/src``. ``PNR_UNITS`` selects a subset. Before the flow,
Verilator lints the unit as its own top with the macros and its size
defines. ``scripts/pnr_report.py`` reads the flow's reports and prints the
table below; it fails on a missing report, an unread figure or a unit that
misses a criterion.

+------------------------+---------------------------------------------------+
| Setting                | Value                                             |
+========================+===================================================+
| Clock                  | 2712 ps, propagated after clock tree synthesis    |
+------------------------+---------------------------------------------------+
| Port delays            | every data port (reset included) 1085 ps maximum  |
|                        | and 40 ps minimum in, 1085 ps maximum and -20 ps  |
|                        | minimum out; the budget is given in the SDC       |
+------------------------+---------------------------------------------------+
| Floorplan              | 45 % core utilization, square core, 2 um margin,  |
|                        | placement density 0.60; the units of section 4.2  |
|                        | with many ports or a RAM macro have a lower       |
|                        | utilization, and ``sched`` a core of aspect       |
|                        | ratio 1.6                                         |
+------------------------+---------------------------------------------------+
| Timing repair          | every failing endpoint (``TNS_END_PERCENT`` 100)  |
|                        | after placement, clock tree and global routing,   |
|                        | hold repaired to a 10 ps margin (0 for            |
|                        | ``corr_ne``); for the units of section 4.2 whose  |
|                        | inputs mostly load flops, the resizer's buffer    |
|                        | cap after the clock tree is raised from 20 % of   |
|                        | the instances (``syn/hold_buffers.tcl``)          |
+------------------------+---------------------------------------------------+
| Corners                | WC (SS) for setup and repair, BC (FF) checked     |
|                        | too; parasitics extracted from the routed wires   |
+------------------------+---------------------------------------------------+
| Macros                 | ``fakeregfile_128x64`` and ``fakeram7_2048x39``,  |
|                        | 2 um halo, platform macro placement and power     |
|                        | grid                                              |
+------------------------+---------------------------------------------------+

A unit above 40,000 cells is laid out at a reduced size, chosen by the size
macros of ``rtl/include/hld_defs.vh`` (guarded by ``ifndef``) and passed as
``VERILOG_DEFINES`` of its run, or as its sub-units where no reduction
reaches 40,000 cells. The normal build is unchanged (``make lint`` and
``make elab`` pass), and each reduced configuration passes Verilator lint
(``make lint-pnr``). The term sum of the actuator now takes 1, 2, 4 or 8
terms, the missing tree inputs reading zero, so that a reduced actuator
keeps its three adder levels and its latency. The pair sum of the
crest-reduction stage takes any generator count, an odd count completing
its last pair with zero.

4.2 Units
---------

The units laid out are given in the table below with their size defines and
their cells in synthesis. A unit that cannot be reduced below 40,000 cells
is split, and its modules are laid out on their own, each at full size
unless defines are given.

The modules that hold the split units are structural. The top
(``hld_dfe_top``), the transmit path (``hld_tx_path``), the engine
(``hld_engine``), the alignment (``hld_eng_align``), the accumulator
(``hld_eng_corr``) and the solver (``hld_eng_solver``) contain only unit
instances, RAM wrapper instances and wires, and the logic of their own sits
in one module each (``hld_dfe_top_write_select``, ``hld_tx_path_control``,
``hld_engine_control``, ``hld_eng_align_buffer``, ``hld_eng_corr_control``
and ``hld_eng_solver_select``), which is a unit. The RAM wrapper of the
capture buffers and of the solver's working RAM (``ram``) and the two
stream slices of a path (``slice_in``, ``slice_out``) are units too, so
every module that makes a cell is inside a laid-out unit. The wires that
join the units are not laid out, because the whole design is not laid out
in one piece. A path between units is timed whole by ``make synth``
(section 3) and at each end by the port budget of its units.

+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| Unit                | Module                        | Size defines               | Cells   | Reason                         |
+=====================+===============================+============================+=========+================================+
| ``halfband``        | ``hld_halfband``              | none                       | 17,783  | Full size                      |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``capture``         | ``hld_eng_capture``           | none                       | 18,114  | Full size                      |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``builder``         | ``hld_pulse_builder``         | none                       | 31,171  | Full size                      |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``sched``           | ``hld_eng_sched``             | none                       | 42,098  | Full size, with the health     |
|                     |                               |                            |         | monitor and the coefficient    |
|                     |                               |                            |         | store                          |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``regfile``         | ``hld_regfile``               | none                       | 32,942  | Full size, apart from the      |
|                     |                               |                            |         | engine registers               |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``eng_regs``        | ``hld_eng_regs``              | none                       | 11,010  | Full size                      |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``actuator``        | ``hld_dpd_actuator``          | ``HLD_DPD_NUM_TERMS=1``,   | 32,993  | 1 of 8 terms, with 2 table     |
|                     |                               | ``HLD_DPD_TERM_W=1``       |         | macros                         |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``cfr_gen``         | ``hld_cfr_gen``               | none                       | 12,874  | Stage split, one pulse         |
|                     |                               |                            |         | generator on a 20 % core       |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``cfr_cordic``      | ``hld_cfr_cordic``            | none                       | 16,694  | Stage split, its CORDIC        |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``cfr_pool``        | ``hld_cfr_pool``              | none                       | 7,166   | Stage split, pulse pool        |
|                     |                               |                            |         | (allocation and contribution   |
|                     |                               |                            |         | sum)                           |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``cfr_stage``       | ``hld_cfr_stage``             | ``HLD_CFR_NUM_GEN=1``,     | 41,124  | Stage split, the rest of the   |
|                     |                               | ``HLD_CFR_GEN_W=1``        |         | stage at 1 of 8 generators.    |
|                     |                               |                            |         | Above 40,000                   |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``corr_target``     | ``hld_eng_corr_target``       | none                       | 29,966  | Accumulator split, target unit |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``corr_mac``        | ``hld_eng_corr_mac``          | none                       | 10,062  | Accumulator split, one         |
|                     |                               |                            |         | multiply-accumulator           |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``corr_gen``        | ``hld_eng_corr_gen``          | none                       | 4,753   | Accumulator split, one basis   |
|                     |                               |                            |         | generator                      |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``corr_stream``     | ``hld_eng_corr_stream``       | none                       | 12,559  | Accumulator split, sample      |
|                     |                               |                            |         | stream                         |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``corr_ne``         | ``hld_eng_corr_ne``           | none                       | 5,425   | Accumulator split,             |
|                     |                               |                            |         | normal-equation store with its |
|                     |                               |                            |         | RAM macro                      |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``solver_front``    | ``hld_eng_solver_front``      | none                       | 15,962  | Solver split, front end        |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``solver_conv``     | ``hld_eng_solver_conv``       | none                       | 13,497  | Solver split, conversion       |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``solver_control``  | ``hld_eng_solver_control``    | none                       | 943     | Solver split, control          |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``solver_reader``   | ``hld_eng_solver_reader``     | none                       | 634     | Solver split, normal-equation  |
|                     |                               |                            |         | reader                         |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``solver_datapath`` | ``hld_eng_solver_datapath``   | ``HLD_MAX_BASIS=2``,       | 39,633  | Solver split, datapath at 2 of |
|                     |                               | ``HLD_VEC_W=96``,          |         | 32 basis entries (74,542 cells |
|                     |                               | ``HLD_NUM_BASIS_W=2``,     |         | at full size)                  |
|                     |                               | ``HLD_BASIS_INDEX_W=1``    |         |                                |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_lag``       | ``hld_eng_align_lag``         | ``HLD_ALIGN_GROUP_LAGS=2`` | 21,845  | Alignment split, lag           |
|                     |                               |                            |         | correlator at 2 of 16 lags in  |
|                     |                               |                            |         | flight (138,536 cells at full  |
|                     |                               |                            |         | size)                          |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_filter``    | ``hld_eng_align_filter``      | none                       | 34,329  | Alignment split, filter        |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_error``     | ``hld_eng_align_error``       | none                       | 29,118  | Alignment split, error         |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_peak``      | ``hld_eng_align_peak``        | none                       | 7,109   | Alignment split, peak search   |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_gain``      | ``hld_eng_align_gain``        | none                       | 6,312   | Alignment split, gain          |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_seq``       | ``hld_eng_align_seq``         | none                       | 5,431   | Alignment split, sequencer     |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_mul``       | ``hld_eng_align_mul``         | none                       | 1,606   | Alignment split, multiplier    |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_hold``      | ``hld_eng_align_hold``        | none                       | 488     | Alignment split, delay hold    |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_log``       | ``hld_eng_align_log``         | none                       | 330     | Alignment split, logarithm     |
|                     |                               |                            |         | (one of two)                   |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_divider``   | ``hld_seq_divider``           | parameters of its instance | 1,501   | Alignment split, divider       |
|                     |                               | in the alignment           |         |                                |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``align_buffer``    | ``hld_eng_align_buffer``      | none                       | 1,036   | Alignment logic: buffer reads, |
|                     |                               |                            |         | read tags, write-back and      |
|                     |                               |                            |         | delay estimate                 |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``corr_control``    | ``hld_eng_corr_control``      | none                       | 4,247   | Accumulator logic: job         |
|                     |                               |                            |         | control, entry walk, pass data |
|                     |                               |                            |         | and buffer ports               |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``engine_control``  | ``hld_engine_control``        | none                       | 566     | Engine logic: observation      |
|                     |                               |                            |         | ready, buffer and load port    |
|                     |                               |                            |         | routing, swap hold             |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``solver_select``   | ``hld_eng_solver_select``     | none                       | 5,229   | Solver logic: cache vector     |
|                     |                               |                            |         | reads, job clear               |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``ram``             | ``hld_ram_sp``                | none                       | 40      | Capture buffer and solver      |
|                     |                               |                            |         | working RAM, one macro         |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``path_control``    | ``hld_tx_path_control``       | none                       | 752     | Transmit path logic: advance   |
|                     |                               |                            |         | enable, slice handshakes,      |
|                     |                               |                            |         | index and registers            |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``slice_in``        | ``hld_stream_fifo2``          | ``WIDTH`` 32               | 277     | Input slice of a path          |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``slice_out``       | ``hld_stream_fifo2``          | ``WIDTH`` 64               | 523     | Output slice of a path         |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+
| ``write_select``    | ``hld_dfe_top_write_select``  | none                       | 488     | Top logic: owner select of the |
|                     |                               |                            |         | term and table write ports     |
+---------------------+-------------------------------+----------------------------+---------+--------------------------------+

The cells of ``regfile``, ``align_seq`` and the units after
``align_divider`` are those of the synthesis step of their own layout run
on this release's RTL. The cells of the other units of the first nine
apart from ``actuator`` were measured by ``make synth`` on an earlier RTL
(section 2). The count of ``solver_datapath`` is
that of the earlier RTL. The others were measured by a
synthesis-only run of the flow with the settings of ``make
pnr``, each with its submodules. ``actuator``, ``cfr_pool``,
``cfr_stage``, ``corr_ne``, ``solver_datapath`` and ``align_lag`` were
synthesized as their own top. The other modules of a split unit were
counted inside a run of their parent (the accumulator with 4
multiply-accumulators, the solver and the alignment at full size), which
can differ by a few percent from a run of the module alone: a solver
multiplier has 13,206 cells in the solver and 12,960 in the datapath run.
``cfr_gen`` has 3,657 ports, which do not fit along the edge of a 45 % core
(pin placement fails), so its core is sized for 20 %, and ``builder``
(4,490 port bits) and ``regfile`` (4,873) for 30 %. ``corr_control``
(2,165 port bits), ``solver_select`` (1,645), ``engine_control`` (880) and
``write_select`` (664) have far more port bits than cells, so their cores
are sized for their pins (15, 20, 12 and 12 %). ``sched`` holds the
coefficient store's 166.6 um tall RAM macro, which does not fit in a
square core of 45 %. Its core has an aspect ratio of 1.6 at 40 %, because
a square core at 25 % gave its flops a clock insertion delay of about
450 ps at WC. The ``ram`` unit holds the same macro and little else, so
its core is sized for 10 %. Hold is repaired to a
10 ps margin rather than to zero, because detailed routing can take a few
picoseconds off a hold slack that was repaired on global-route parasitics
(a table macro pin of the actuator ended 1.3 ps short at BC).
``corr_ne`` holds the 166.6 um tall buffer macro, so its square core is
sized for the macro (12 %). Over 2,000 of its flops take a port directly,
and hold repair to the 10 ps margin reached the buffer limit of the
resizer (RSZ-0060) after clock tree synthesis, so its hold is repaired to
zero. The units ``sched``, ``ram``, ``align_buffer``, ``corr_control`` and
``align_divider`` also have many flops or macro pins loaded straight from
input ports. Each
such input is padded up to the clock insertion delay of the unit, which
takes more buffers than the resizer's default cap of 20 % of the
instances, so ``syn/hold_buffers.tcl`` raises the cap of the repair after
clock tree synthesis to 40 % (``sched``, ``corr_control``,
``align_divider``), 60 % (``ram``) or 100 % (``align_buffer``). The hold margin stays 10 ps.

The reductions and splits are as follows:

* Predistortion actuator. At 2 of its 8 terms it holds 51,881 cells, above
  40,000, because the magnitude roots, the sample pipeline and the term
  sums do not shrink with the terms. It is laid out at 1 term, 32,993 cells
  with 2 table macros. With a single term the term configuration is
  indexed by the bank alone, and a write to any term other than 0 is
  dropped.
* Crest-reduction stage (142,158 cells). With 2 of its 8 generators it
  holds 58,995 cells and with 1 still 41,124, because its CORDIC (15,651
  cells in that run), a generator (12,771) and its sample delay (2,093
  registers) do not shrink. The generator and the CORDIC, which hold the
  stage's worst paths before placement (1249.5 and 1255.8 ps), and the
  pulse pool (``hld_cfr_pool``, the allocation and the contribution sum of
  all 8 generators) are laid out at full size. The rest of the stage
  (sample delay, detection, clip and output rounding) is laid out in the
  stage at 1 generator, the only unit above 40,000 cells, because no
  reduction of the stage reaches that figure.
* Correlation accumulator (371,477 cells in section 2). With 4 of its 16
  multiply-accumulators it holds 126,200 cells. Each lane (a
  multiply-accumulator and two basis generators) holds 19,568, so at 2
  lanes, the fewest that elaborate, the lanes and the stream alone hold
  51,695. Fewer multiply-accumulators also fail lint, because the pass
  width ``HLD_CORR_PASS_W`` has no guard while the normal-equation address
  is built from the pass and the lane. The 4-lane count was taken with that
  width unchanged. The accumulator's own logic is laid out as
  ``corr_control``.
* Solver (105,619 cells). Its control does not elaborate cleanly with 8 or
  16 basis entries: its idle state constant takes the width of the basis
  index, and a part select of the normal-equation address runs out of
  range. Its datapath holds 74,542 cells, and each basis entry adds about
  1,150 cells of inverse and cache registers (46,471 at 8 entries), while
  its two multipliers (12,960 cells each), its root and its divider do not
  shrink. The datapath is laid out at 2 entries and the other modules at
  full size, its working RAM as the unit ``ram``.
* Alignment (225,991 cells). Its lag correlator works on 16 lags at a time
  (138,536 cells), a count that ``hld_eng_align`` sets itself, so
  ``HLD_ALIGN_GROUP_LAGS`` sets only the default of the correlator laid out
  on its own. The rest of the alignment holds 87,455 cells and has no size
  of its own, so its modules are laid out at full size. The widths of the
  divider's instance are passed as parameters of the top
  (``VERILOG_TOP_PARAMS``), which the slang front end applies with ``-G``,
  and so are the widths of the two stream slices. The alignment's own
  logic is laid out as ``align_buffer``. The divider operands and the
  flat-peak test are formed in the sequencer, next to their registers,
  because the 58-bit operand sum ran from the input ports of
  ``align_buffer`` to its output ports and missed their budget by 29.6 ps
  after placement.

The register file and the engine registers hold 45,941 cells together,
but no module holds both but the whole design (one sits in the top, the
other in the engine), so the two are laid out separately.

4.3 Results
-----------

The figures of each unit after routing are given in the table below, as
``make pnr`` prints them (``scripts/pnr_report.py``): cells without fill
and tap cells, design area and core utilization, worst setup (WNS) and
hold slack at each corner on the extracted parasitics, violations after
the router's last iteration and signal nets without a routed wire. A unit
passes with every net routed, no router violation and no negative slack.

+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| Unit                  | Cells    | Area      | Util.   | WNS WC   | Hold     | WNS BC   | Hold     | DRC   | Unrouted   | Status    |
|                       |          | (um^2)    | (%)     | (ps)     | WC       | (ps)     | BC       |       |            |           |
|                       |          |           |         |          | (ps)     |          | (ps)     |       |            |           |
+=======================+==========+===========+=========+==========+==========+==========+==========+=======+============+===========+
| ``halfband``          | 17,221   | 2276.0    | 45.0    | 1008.9   | 47.5     | 1323.5   | 27.4     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``capture``           | 19,814   | 2415.0    | 50.0    | 1028.7   | 47.9     | 1439.9   | 29.0     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``builder``           | 36,595   | 4950.0    | 34.0    | 629.5    | 56.5     | 1200.9   | 24.6     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``sched``             |          |           |         |          |          |          |          |       |            | miss      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``regfile``           |          |           |         |          |          |          |          |       |            | stopped   |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``eng_regs``          | 12,983   | 1720.0    | 52.0    | 0.5      | 51.4     | 260.0    | 32.0     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``actuator``          | 34,055   | 4910.0    | 47.0    | 625.5    | 97.1     | 1193.1   | 18.1     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``cfr_gen``           | 16,295   | 1842.0    | 24.0    | 887.3    | 19.0     | 1261.5   | 14.3     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``cfr_cordic``        | 15,753   | 1946.0    | 45.0    | 771.7    | 47.2     | 1249.4   | 28.6     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``cfr_pool``          | 8,482    | 1096.0    | 51.0    | 189.9    | 25.1     | 377.5    | 22.5     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``cfr_stage``         |          |           |         |          |          |          |          |       |            | stopped   |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``corr_target``       | 32,966   | 4122.0    | 49.0    | 55.2     | 50.1     | 322.5    | 22.3     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``corr_mac``          | 10,022   | 1257.0    | 46.0    | 246.3    | 36.7     | 1001.1   | 27.3     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``corr_gen``          | 5,355    | 593.0     | 50.0    | 927.5    | 17.5     | 1366.3   | 24.8     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``corr_stream``       | 13,126   | 1733.0    | 47.0    | 316.3    | 53.6     | 1022.2   | 24.7     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``corr_ne``           | 8,862    | 4349.0    | 13.0    | 865.4    | 51.2     | 1237.5   | 16.5     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``corr_control``      | 7,497    | 844.0     | 22.0    | 234.5    | 51.0     | 403.9    | 30.1     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``solver_front``      | 16,621   | 1925.0    | 47.0    | 85.7     | 66.6     | 320.0    | 35.9     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``solver_conv``       | 13,787   | 1738.0    | 47.0    | 61.7     | 56.1     | 323.3    | 32.8     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``solver_control``    | 1,291    | 146.0     | 55.0    | 268.1    | 18.8     | 417.1    | 28.4     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``solver_reader``     | 659      | 86.0      | 50.0    | 286.0    | 18.5     | 422.8    | 30.2     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``solver_datapath``   | 39,776   | 5077.0    | 47.0    | 25.1     | 57.4     | 921.3    | 25.3     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``solver_select``     | 6,581    | 608.0     | 25.0    | 9.1      | 84.5     | 264.7    | 52.7     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_lag``         | 21,776   | 2726.0    | 46.0    | 826.0    | 65.3     | 1354.2   | 37.2     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_filter``      | 34,171   | 4354.0    | 46.0    | 934.3    | 66.6     | 1367.3   | 32.6     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_error``       |          |           |         |          |          |          |          |       |            | stopped   |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_peak``        | 7,416    | 1003.0    | 48.0    | 709.9    | 48.5     | 1221.1   | 31.8     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_gain``        | 6,777    | 836.0     | 47.0    | 1262.4   | 24.7     | 1454.1   | 26.3     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_seq``         | 6,123    | 722.0     | 50.0    | 124.7    | 20.9     | 330.9    | 24.5     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_mul``         | 1,909    | 227.0     | 52.0    | 1273.4   | 35.0     | 1471.2   | 36.5     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_hold``        | 603      | 73.0      | 55.0    | 216.4    | 16.5     | 395.0    | 27.2     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_log``         | 411      | 63.0      | 55.0    | 1256.4   | 19.8     | 1469.6   | 27.5     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_divider``     | 1,897    | 235.0     | 55.0    | 1230.0   | 34.2     | 1440.6   | 35.0     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``align_buffer``      | 2,326    | 267.0     | 72.0    | 128.8    | 13.4     | 352.4    | 24.2     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``engine_control``    | 1,383    | 133.0     | 24.0    | 105.3    | 12.8     | 327.0    | 24.6     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``ram``               | 928      | 3570.0    | 11.0    | 1178.4   | 167.4    | 1415.2   | 108.6    | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``path_control``      | 1,148    | 153.0     | 60.0    | 275.5    | 16.5     | 419.0    | 29.9     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``slice_in``          | 401      | 56.0      | 58.0    | 1311.9   | 18.8     | 1483.4   | 31.6     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``slice_out``         | 822      | 112.0     | 60.0    | 1185.5   | 15.0     | 1434.7   | 29.3     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+
| ``write_select``      | 1,112    | 94.0      | 24.0    | 240.2    | 84.2     | 393.6    | 52.0     | 0     | 0          | pass      |
+-----------------------+----------+-----------+---------+----------+----------+----------+----------+-------+------------+-----------+

Thirty-six of the 40 units pass every criterion after routing. The units
laid out on this release's RTL are ``corr_target``, ``corr_mac``, ``corr_gen``, ``corr_stream``, ``corr_control``, ``cfr_pool``, ``align_peak``, ``align_gain``, ``align_seq``, ``align_divider``, ``align_buffer``, ``engine_control``, ``solver_select``, ``ram``, ``path_control``, ``slice_in``, ``slice_out`` and ``write_select``. The others that pass
were laid out on earlier RTL that this release leaves unchanged for them:
``halfband``, ``capture``, ``builder``, ``eng_regs``, ``actuator``, ``cfr_gen``, ``cfr_cordic``, ``corr_ne``, ``solver_front``, ``solver_conv``, ``solver_control``, ``solver_reader``, ``solver_datapath``, ``align_lag``, ``align_filter``, ``align_mul``, ``align_hold`` and ``align_log``. Four units have no passing result: ``sched`` misses hold, and the runs of ``regfile``, ``cfr_stage`` and ``align_error`` on this release did not reach the end (below), so ``make pnr`` fails.

``solver_datapath`` missed setup at WC in its first layout by 732.9 ps,
from ``lambda`` through the pivot to ``pivot_fault`` and from ``row``
through the cache row to ``coef_overflow``, which was fixed in the RTL.
The datapath now registers ``lambda`` and the four status flags that the
solver control reads, and the control waits one clock for a flag whose
inputs change in the clock before, so a solve of ``N`` basis functions
takes ``N^2 + 4N`` clocks more.

The engine registers answer a register read in the clock of ``reg_rd``
(section 5.1 of the specification), so their read path runs from the input
port ``reg_rd_addr`` to the output port ``reg_rd_data``. The read data is
selected in groups of 16 words by ``reg_rd_addr[5:2]``, and the compare of
``reg_rd_addr[15:6]`` that picks the group enters only the last AND-OR.
This path is the worst of the unit, with 0.5 ps of setup slack at WC
(``reg_rd_addr[5]`` to ``reg_rd_data[9]``, 7 logic cells and 4 buffers).

``regfile`` missed setup at WC by 0.9 ps in its layout on the previous
release's RTL, on the path from the input port ``swap_armed[2]`` through
the write refusal of the path registers to the output port
``dpd_term_wr[2]``, which hold repair had slowed with two buffers. The
refusal is now split into a ready term from the decode and the registers
and a bar from the late ports (``swap_armed``, ``dpd_write_blocked``,
``engine_owns_next``, ``engine_owns``, ``commit_pending``), which enter at
the last gate or two. Yosys proves the new path registers equal to the old.
The floorplan estimate of the worst path from an input port to an output
port went from 188.9 to 432.1 ps of setup slack at WC. The layout of this
RTL was stopped once by the kernel for memory in detailed routing and its
second run had not ended when this release was made, so the unit has no
result.

Every port has a budget of 1085 ps of the 2712 ps clock on either side
(section 4.1), which assumes that a unit registers each port on one side,
so a path from an input port straight to an output port keeps 542 ps for
its logic. The logic units of the structural modules have such paths by
nature. The owner select (``write_select``) and the cache vector select
(``solver_select``) are combinational, and ``solver_select`` passes with
9.1 ps of setup slack at WC, the least margin after ``eng_regs``.

``sched`` misses hold. Its store macro is 166.6 um tall, and in a square
core at 25 % the clock reached its flops about 450 ps after the edge at
WC. Its 3,381 flops that load input ports directly need that much padding
against the 40 ps minimum input delay, and the hold repair after clock
tree synthesis stopped at -302.5 ps when the resizer reached its buffer
cap. The second layout has a core of aspect ratio 1.6 at 40 % and a raised
cap (section 4.2). The insertion delay fell to about 394 ps, but the
repair inserted no more buffers from -229.6 ps on (3,023 endpoints, 3.8 %
more area), although the worst endpoints have over 1,300 ps of setup
slack, and the run was stopped there. A tree of ``BUFx12f`` buffers on the
same placement cut the insertion delay by 35 ps only. Both runs are
counted as attempts, and the miss is in the known issues.

``cfr_stage`` (the stage at 1 generator, 41,124 cells) was stopped in
detailed routing, with 13,572 router violations at 20 % of its second
iteration and 12 GB of memory, to free the machine for ``regfile`` and the
CI. It has no result. The layout of ``align_error`` was stopped three times in
detailed routing to free memory and had not ended when this release was
made, so it has no result either.

The hold slack at BC is the smallest margin of most units, between 14 and
53 ps.

5. What was not run
===================

The following steps have not been run:

* floorplan to routing of the whole design in one piece, so the wires
  between the units are not laid out;
* routing to the end of the units marked ``stopped`` in section 4.3, and of
  ``sched``, whose runs were stopped after clock tree synthesis;
* a new layout of the units that pass on earlier RTL (section 4.3), whose
  RTL this release leaves unchanged;
* simulation of the whole-design netlist, which exceeds the memory of the
  build machine (verification plan, section 11); the gate-level checks ran
  on the routed netlists of most of the laid-out units.
