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
table copy is placed in a ``fakeregfile_128x64`` macro. Every unit is kept
as its own module.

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

The full design was not synthesized in one run. One transmit path
(``hld_tx_path``) took 36 minutes and at most 2.2 GB of memory, most of it
in the technology mapping of the 16 pulse generators and the 16 complex
multipliers of the path, so a run of ``hld_dfe_top`` with its four paths
is expected to take well over two hours. The transmit path and the register
file were therefore synthesized as units with the same configuration and
constraints, selected by ``HLD_TOP``:

.. code-block:: text

   make synth HLD_TOP=hld_tx_path
   make synth HLD_TOP=hld_regfile

Timing is checked by OpenSTA on the synthesized netlist. The paths from
``rst_n`` are left out, because the reset nets are not yet buffered before
placement. In a unit run of ``hld_tx_path`` the path reset is an input port
that is given the 40 % input budget, while at the top level it comes
straight from a register of the register file. The worst slack of each unit
is therefore given twice, first with only ``rst_n`` left out and then with
the path reset left out as well.

2. Cells and area
=================

The cells and area of each unit are given in the table below. A unit's
figure includes its submodules and, for the actuator, its 16 table macros
(275.2 um^2 each).

+------------------------------+-----------+-----------+-----------------------------------+
| Unit                         | Cells     | Area      | Measured by                       |
|                              |           | (um^2)    |                                   |
+==============================+===========+===========+===================================+
| CFR stage 1 (``u_cfr1``)     | 142,831   | 17,416.6  | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| CFR stage 2 (``u_cfr2``)     | 143,084   | 17,464.4  | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| Pulse builder                | 31,106    | 4,356.5   | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| Half-band interpolator       | 18,319    | 2,317.4   | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| DPD actuator                 | 167,773   | 25,274.0  | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| Input and output slices      | 800       | 131.2     | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| Path glue                    | 753       | 117.4     | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| Transmit path, total         | 504,666   | 67,077.5  | ``make synth HLD_TOP=hld_tx_path``|
+------------------------------+-----------+-----------+-----------------------------------+
| Register file                | 33,350    | 4,349.2   | ``make synth HLD_TOP=hld_regfile``|
+------------------------------+-----------+-----------+-----------------------------------+

Four paths and the register file add up to 2,052,014 cells and
272,659 um^2. This sum is not a synthesized figure, because the top-level
glue was not synthesized and no optimization across the unit boundaries
took place.

The largest parts of a path are listed in the table below.

+---------------------------------------+-----------+-----------+------------+
| Part                                  | Cells     | Area      | Share of   |
|                                       |           | (um^2)    | path area  |
+=======================================+===========+===========+============+
| 16 pulse generators (8 per stage)     | 207,980   | 24,959.3  | 37 %       |
+---------------------------------------+-----------+-----------+------------+
| 8 actuator terms of 2 lanes (16       | 139,392   | 21,521.6  | 32 %       |
| complex multipliers, 16 table macros) |           |           |            |
+---------------------------------------+-----------+-----------+------------+
| 2 CORDICs                             | 32,161    | 3,790.5   | 6 %        |
+---------------------------------------+-----------+-----------+------------+

A generator costs 13,002 cells and 1,560 um^2. Most of it is taken by its
four 20 x 18 bit real products. The select of one 36-bit entry from the 96
entries of the two pulse banks is the smaller part. Forming the complex
product with three multipliers and pre-adders instead of four multipliers
would remove about a quarter of the product area. It changes the
arithmetic of every generator and has not been made.

3. Timing
=========

No setup path fails. The worst setup slack of each unit at the WC corner is
given in the table below, measured by ``make synth HLD_TOP=hld_tx_path``
and ``make synth HLD_TOP=hld_regfile`` (report
``synth_unit_slack.rpt``).

+----------------------------------+-----------------+-----------------+
| Unit (endpoints inside it)       | Slack without   | Slack without   |
|                                  | ``rst_n`` (ps)  | both resets (ps)|
+==================================+=================+=================+
| CFR stage, own logic             | 938.1           | 1197.3          |
+----------------------------------+-----------------+-----------------+
| CFR stage, pulse generators      | 846.2           | 1242.8          |
+----------------------------------+-----------------+-----------------+
| CFR stage, CORDIC                | 1029.3          | 1199.2          |
+----------------------------------+-----------------+-----------------+
| Pulse builder, own logic         | 1082.4          | 1082.4          |
+----------------------------------+-----------------+-----------------+
| Pulse builder, tap pipeline      | 1249.2          | 1249.2          |
+----------------------------------+-----------------+-----------------+
| Pulse builder, dividers          | 1258.5          | 1563.1          |
+----------------------------------+-----------------+-----------------+
| Half-band interpolator           | 1007.9          | 1530.4          |
+----------------------------------+-----------------+-----------------+
| DPD actuator, own logic          | 281.7           | 531.5           |
+----------------------------------+-----------------+-----------------+
| DPD actuator, magnitude root     | 1.1             | 917.7           |
+----------------------------------+-----------------+-----------------+
| DPD actuator, term sums          | 63.9            | 980.4           |
+----------------------------------+-----------------+-----------------+
| DPD actuator, complex multipliers| 64.6            | 981.2           |
+----------------------------------+-----------------+-----------------+
| DPD actuator, table read         | 222.6           | 1139.1          |
+----------------------------------+-----------------+-----------------+
| Input and output slices          | 1087.6          | 1367.0          |
+----------------------------------+-----------------+-----------------+
| Path outputs                     | 88.6            | 986.2           |
+----------------------------------+-----------------+-----------------+
| Register file, registers         | 1116.8          | 1116.8          |
+----------------------------------+-----------------+-----------------+
| Register file outputs            | 264.7           | 264.7           |
+----------------------------------+-----------------+-----------------+

Every path of the transmit path with less than 900 ps of slack runs
through the path's advance enable, except the boundary counter of the
actuator (531.5 ps), whose period decrement and compare start at the
``boundary_period`` port with its 1085 ps input budget. The enable is
decoded from the output slice count and the path reset and loads every
register of the path, about 24,000 flip-flops. Before placement its buffer
trees are the ones Yosys builds inside each module, with transition times
up to 1.26 ns. The smallest slack, 1.1 ps, starts at the path reset port
with its 1085 ps input budget. At the top level the path reset leaves a
register, so that budget is not spent. The worst register-to-register path
that carries data alone (a generator product into the pair sum of a CFR
stage) has 1197.3 ps of slack.

The register file outputs (264.7 ps) are checked against the 1085 ps output
budget, which stands in for the logic of the path inputs they drive at the
top level.

Before clock tree synthesis the hold check fails by 10 ps at the write
pins of the table macros, which are driven straight from the input ports in
a unit run (40 ps minimum input delay against a 50 ps macro hold time).

4. Adaptation engine
====================

The figures of this section were measured on the previous release of the
engine. The engine of the current release adds the held loop delay, the
regularization centred on the applied vector and the new dispatch rules,
and has not been synthesized yet.

The engine was synthesized as a unit with the same configuration and
constraints (``make synth HLD_TOP=hld_engine``). It had 757,624 cells and
116,000 um^2, including its five ``fakeram7_2048x39`` macros (four capture
buffers and the normal-equation memory). The largest parts are the 16 lag
multipliers of the alignment (138,371 cells) and the 16 multiply-accumulators
of the correlation accumulator with their 32 basis generators.

No setup path fails at the WC corner before placement. The worst slack of
each engine unit is given in the table below, from the same report as in
section 3.

+----------------------------------+-----------------+
| Unit                             | Worst slack (ps)|
+==================================+=================+
| Engine outputs (40 % budget)     | 26.6            |
+----------------------------------+-----------------+
| Alignment                        | 948.8           |
+----------------------------------+-----------------+
| Capture                          | 1020.9          |
+----------------------------------+-----------------+
| Correlation accumulator          | 1087.5          |
+----------------------------------+-----------------+
| Scheduler and health monitor     | 908.3           |
+----------------------------------+-----------------+
| Engine registers                 | 953.0           |
+----------------------------------+-----------------+
| Solver                           | 828.5           |
+----------------------------------+-----------------+

The worst hold slack before clock tree synthesis is 13.0 ps at the write
data pins of the normal-equation macro.

5. What was not run
===================

The following steps have not been run:

* synthesis of ``hld_dfe_top`` as a whole to its end. One run, of the
  transmit paths and register file of the current release with the
  previous engine, was still in the ABC mapping of the uniquified
  modules after about 3 hours;
* synthesis of the current engine;
* floorplan, placement, clock tree synthesis and routing, so no figure
  above includes wires, and the advance enable and reset trees are not yet
  buffered;
* timing at the BC corner, and hold repair;
* synthesis of the engine as part of the whole design.
