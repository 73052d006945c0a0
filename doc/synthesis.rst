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
``make synth``. On the 8-core machine the Yosys step took 79 minutes and
2.3 GB of memory, and the timing report on the flattened netlist took 10
minutes and 11 GB. ``make synth`` fails when the Yosys log reports an
undriven net. ``HLD_TOP`` still selects a unit for a shorter run.

Timing is checked by OpenSTA on the synthesized netlist. The paths from
``rst_n`` are left out, because the reset nets are not yet buffered before
placement.

2. Cells and area
=================

The figures of sections 2 and 3 were measured on the previous release. The
solver, the alignment and the engine registers have since been split into
smaller modules, and the mode-change rules, the capture drain at the slot
boundary and the term sum for reduced actuators were added. ``make synth``
has not been run on the current RTL.

The cells and area of the whole design and of its units are given in the
table below, measured by ``make synth``. A unit's figure includes its
submodules and macros (275.2 um^2 for each table macro, 3,370 um^2 for each
engine buffer macro). The design totals 2,812,786 cells and
388,571.9 um^2.

+--------------------------------------------+-----------+-----------+
| Unit                                       | Cells     | Area      |
|                                            |           | (um^2)    |
+============================================+===========+===========+
| Whole design (``hld_dfe_top``)             | 2,812,786 | 388,571.9 |
+--------------------------------------------+-----------+-----------+
| Four transmit paths                        | 2,009,700 | 267,186.7 |
+--------------------------------------------+-----------+-----------+
| One transmit path (``hld_tx_path``)        | 502,425   | 66,796.7  |
+--------------------------------------------+-----------+-----------+
| CFR stage, each of two                     | 142,158   | 17,326.6  |
+--------------------------------------------+-----------+-----------+
| Pulse generator, each of 8 per stage       | 12,957    | 1,552.1   |
+--------------------------------------------+-----------+-----------+
| CORDIC, one per stage                      | 15,455    | 1,830.0   |
+--------------------------------------------+-----------+-----------+
| Pulse builder                              | 31,070    | 4,355.1   |
+--------------------------------------------+-----------+-----------+
| Half-band interpolator                     | 17,783    | 2,250.0   |
+--------------------------------------------+-----------+-----------+
| DPD actuator, with 16 table macros         | 167,703   | 25,289.8  |
+--------------------------------------------+-----------+-----------+
| Complex multiplier, each of 16             | 8,593     | 1,050.0   |
+--------------------------------------------+-----------+-----------+
| Input and output slices                    | 800       | 131.2     |
+--------------------------------------------+-----------+-----------+
| Adaptation engine (``hld_engine``), with   | 768,903   | 116,999.3 |
| five buffer macros                         |           |           |
+--------------------------------------------+-----------+-----------+
| Alignment                                  | 223,029   | 27,704.7  |
+--------------------------------------------+-----------+-----------+
| Lag correlator of the alignment            | 135,758   | 16,800.0  |
+--------------------------------------------+-----------+-----------+
| Capture                                    | 18,092    | 2,250.2   |
+--------------------------------------------+-----------+-----------+
| Correlation accumulator, with the          | 371,477   | 47,387.9  |
| normal-equation macro                      |           |           |
+--------------------------------------------+-----------+-----------+
| Basis generators (32)                      | 152,096   | 17,121.3  |
+--------------------------------------------+-----------+-----------+
| Multiply-accumulators (16)                 | 167,152   | 20,320.0  |
+--------------------------------------------+-----------+-----------+
| Solver                                     | 107,695   | 16,507.5  |
+--------------------------------------------+-----------+-----------+
| Scheduler and coefficient store            | 38,144    | 8,409.2   |
+--------------------------------------------+-----------+-----------+
| Engine registers                           | 8,937     | 1,121.5   |
+--------------------------------------------+-----------+-----------+
| Four capture buffer macros                 | 160       | 13,480.0  |
+--------------------------------------------+-----------+-----------+
| Register file (``hld_regfile``)            | 33,695    | 4,337.5   |
+--------------------------------------------+-----------+-----------+

The 16 pulse generators take 41 % of a transmit path's cells and the 16
complex multipliers of the actuator 27 %. A generator's area is mostly its
four 20 x 18 bit real products. Forming the complex product with three
multipliers and pre-adders instead of four would remove about a quarter of
the product area. It changes the rounding of every generator and has not
been made.

3. Timing
=========

No setup path fails at the WC corner before placement. The worst setup
slack of the whole design is 872.1 ps, and the total negative slack is 0.
The worst setup slack of each unit is given in the table below, measured
by ``make synth`` (report ``synth_unit_slack.rpt``). Each row holds the
endpoints inside the unit and not inside a unit listed below it, and the
four paths share their rows.

+---------------------------------------------+-----------------+
| Unit (endpoints inside it)                  | Worst slack (ps)|
+=============================================+=================+
| Top-level outputs                           | 1401.4          |
+---------------------------------------------+-----------------+
| CFR stage, own logic                        | 1351.3          |
+---------------------------------------------+-----------------+
| CFR stage, pulse generators                 | 1249.5          |
+---------------------------------------------+-----------------+
| CFR stage, CORDIC                           | 1255.8          |
+---------------------------------------------+-----------------+
| Pulse builder, own logic                    | 1660.2          |
+---------------------------------------------+-----------------+
| Pulse builder, tap pipeline                 | 1297.2          |
+---------------------------------------------+-----------------+
| Pulse builder, dividers                     | 1985.4          |
+---------------------------------------------+-----------------+
| Half-band interpolator                      | 1390.8          |
+---------------------------------------------+-----------------+
| DPD actuator, own logic                     | 1280.5          |
+---------------------------------------------+-----------------+
| DPD actuator, magnitude root                | 951.2           |
+---------------------------------------------+-----------------+
| DPD actuator, term sums                     | 1013.9          |
+---------------------------------------------+-----------------+
| DPD actuator, complex multipliers           | 1014.8          |
+---------------------------------------------+-----------------+
| DPD actuator, table macros                  | 1172.6          |
+---------------------------------------------+-----------------+
| Input and output slices                     | 1366.9          |
+---------------------------------------------+-----------------+
| Transmit path, own logic                    | 2165.9          |
+---------------------------------------------+-----------------+
| Engine, own logic and capture buffer macros | 2111.3          |
+---------------------------------------------+-----------------+
| Alignment, lag correlator                   | 966.4           |
+---------------------------------------------+-----------------+
| Alignment, other parts                      | 1077.8          |
+---------------------------------------------+-----------------+
| Capture                                     | 1214.0          |
+---------------------------------------------+-----------------+
| Correlation accumulator                     | 1127.0          |
+---------------------------------------------+-----------------+
| Solver, front end                           | 872.1           |
+---------------------------------------------+-----------------+
| Solver, other parts                         | 1080.0          |
+---------------------------------------------+-----------------+
| Scheduler and coefficient store             | 1618.8          |
+---------------------------------------------+-----------------+
| Engine registers and counters               | 1943.8          |
+---------------------------------------------+-----------------+
| Register file                               | 1474.7          |
+---------------------------------------------+-----------------+

The worst path of the design runs from the shift amount register to the
exponent register of the solver's front end. In the transmit path the
smallest slack (951.2 ps, actuator magnitude root) starts at the count of
the output slice, which decodes the advance enable that loads every
register of the path. Before placement its buffer trees are the ones Yosys
builds inside each module, so the report also lists slews up to 1.26 ns
and load capacitances over the limit on that enable in each actuator.
These are left to the buffering of placement. The worst path of each unit
is written to ``synth_unit_paths.rpt``.

Before clock tree synthesis no hold check fails. The smallest hold slack is
13.1 ps, at the write data pins of the normal-equation macro.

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
|                        | placement density 0.60                            |
+------------------------+---------------------------------------------------+
| Timing repair          | every failing endpoint (``TNS_END_PERCENT`` 100)  |
|                        | after placement, clock tree and global routing    |
+------------------------+---------------------------------------------------+
| Corners                | WC (SS) for setup and repair, BC (FF) checked     |
|                        | too; parasitics extracted from the routed wires   |
+------------------------+---------------------------------------------------+
| Macros                 | ``fakeregfile_128x64``, 2 um halo, platform macro |
|                        | placement and power grid                          |
+------------------------+---------------------------------------------------+

A unit above 40,000 cells is laid out at a reduced size, chosen by the size
macros of ``rtl/include/hld_defs.vh`` (guarded by ``ifndef``) and passed as
``VERILOG_DEFINES`` of its run, or as its sub-units where no reduction
reaches 40,000 cells. The normal build is unchanged (``make lint`` and
``make elab`` pass), and each reduced configuration passes Verilator lint
(``make lint-pnr``). The term sum of the actuator now takes 1, 2, 4 or 8
terms, the missing tree inputs reading zero, so that a reduced actuator
keeps its three adder levels and its latency.

4.2 Units
---------

The units laid out, their size and the reason for it are given in the
table below. The cell counts are those of ``make synth``.

+----------------+------------------------+----------------------------------------+
| Unit           | Module                 | Size, and why                          |
+================+========================+========================================+
| ``halfband``   | ``hld_halfband``       | Full size, 17,783 cells in synthesis   |
+----------------+------------------------+----------------------------------------+
| ``capture``    | ``hld_eng_capture``    | Full size, 18,092 cells                |
+----------------+------------------------+----------------------------------------+
| ``builder``    | ``hld_pulse_builder``  | Full size, 31,070 cells                |
+----------------+------------------------+----------------------------------------+
| ``sched``      | ``hld_eng_sched``      | Full size, 38,144 cells: scheduler,    |
|                |                        | health monitor and coefficient store   |
+----------------+------------------------+----------------------------------------+
| ``regfile``    | ``hld_regfile``        | Full size, 33,695 cells. With the      |
|                |                        | engine registers the unit holds 42,632 |
|                |                        | cells, but no module holds both but    |
|                |                        | the whole design (one sits in the top, |
|                |                        | the other in the engine), so the two   |
|                |                        | are laid out separately                |
+----------------+------------------------+----------------------------------------+
| ``eng_regs``   | ``hld_eng_regs``       | Full size, 8,937 cells: the engine     |
|                |                        | registers and counters                 |
+----------------+------------------------+----------------------------------------+
| ``actuator``   | ``hld_dpd_actuator``   | 2 of its 8 terms (4 complex            |
|                |                        | multipliers, 4 table macros), with     |
|                |                        | ``HLD_ASAP7_MACROS``: the unit that    |
|                |                        | holds its RAM macros. One term would   |
|                |                        | need a 0-bit term select. At 2 terms   |
|                |                        | the unit is estimated from the         |
|                |                        | synthesis table at about 56,000 cells, |
|                |                        | above 40,000, because the magnitude    |
|                |                        | roots, the sample pipeline and the     |
|                |                        | term sums do not shrink with the       |
|                |                        | terms; it keeps the magnitude root,    |
|                |                        | its worst path before placement        |
+----------------+------------------------+----------------------------------------+
| ``cfr_gen``    | ``hld_cfr_gen``        | Full size, 12,957 cells: one pulse     |
|                |                        | generator of the crest-reduction       |
|                |                        | stage. The stage (142,158 cells)       |
|                |                        | cannot be reduced below 40,000: its    |
|                |                        | pair sum is written for 8 generators,  |
|                |                        | and with 2 generators its CORDIC,      |
|                |                        | sample delay and rounding would still  |
|                |                        | leave about 60,000 cells. The          |
|                |                        | generator and the CORDIC hold the      |
|                |                        | stage's worst paths before placement   |
|                |                        | (1249.5 and 1255.8 ps)                 |
+----------------+------------------------+----------------------------------------+
| ``cfr_cordic`` | ``hld_cfr_cordic``     | Full size, 15,455 cells: the CORDIC of |
|                |                        | the crest-reduction stage              |
+----------------+------------------------+----------------------------------------+

The correlation accumulator, the solver, the alignment, the
crest-reduction stage's own logic and the input and output slices are not
laid out (known issues).

4.3 Results
-----------

The figures of each unit after routing are given in the table below, as
``make pnr`` prints them (``scripts/pnr_report.py``): cells without fill
and tap cells, design area and core utilization, worst setup (WNS) and
hold slack at each corner on the extracted parasitics, violations after
the router's last iteration and signal nets without a routed wire. A unit
passes with every net routed, no router violation and no negative slack.

+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| Unit           | Cells | Area   | Util. | WNS WC | Hold   | WNS BC | Hold   | DRC | Unrouted | Status  |
|                |       | (um^2) | (%)   | (ps)   | WC     | (ps)   | BC     |     |          |         |
|                |       |        |       |        | (ps)   |        | (ps)   |     |          |         |
+================+=======+========+=======+========+========+========+========+=====+==========+=========+
| ``halfband``   |       |        |       |        |        |        |        |     |          | stopped |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``capture``    |       |        |       |        |        |        |        |     |          | stopped |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``builder``    |       |        |       |        |        |        |        |     |          | not run |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``sched``      |       |        |       |        |        |        |        |     |          | not run |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``regfile``    |       |        |       |        |        |        |        |     |          | not run |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``eng_regs``   |       |        |       |        |        |        |        |     |          | not run |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``actuator``   |       |        |       |        |        |        |        |     |          | not run |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``cfr_gen``    |       |        |       |        |        |        |        |     |          | not run |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+
| ``cfr_cordic`` |       |        |       |        |        |        |        |     |          | not run |
+----------------+-------+--------+-------+--------+--------+--------+--------+-----+----------+---------+

No unit has finished routing. The runs of the half-band interpolator and
the capture ended in detailed routing (``stopped``), and the capture RTL
has changed since. The timing repair after global routing found no setup
or hold violation in either unit, and on global-route parasitics the worst
setup slack at WC was 989.9 ps in the half-band interpolator and 1017.6 ps
in the capture.

5. What was not run
===================

The following steps have not been run:

* floorplan to routing of the whole design in one piece, and of the units
  listed as not laid out in section 4.2;
* simulation of the synthesized or routed netlist.
