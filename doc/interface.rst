.. ===========================================================================
.. interface.rst : Headland-DFE interface specification
.. ===========================================================================

==========================================
Headland-DFE Interface Specification
==========================================

1. Design
=========

Headland-DFE (``hld_dfe_top``) is a synchronous four-path transmit digital
front end. Each path accepts one complex sample per clock, reduces its crest
factor in two peak-cancellation stages, interpolates by two and predistorts
two samples per clock towards its DAC. One adaptation engine switches a
single observation receiver between the four power amplifiers and refreshes
the predistortion look-up tables of each path in turn.

Everything runs on one clock at 368.64 MHz. This document is the reference
for the ports, the flow control, the arithmetic of every transmit unit, the
register map and every case where two requests meet on one resource. The
transaction-level reference model and the tests are written from it.

Notation. ``>>>`` is an arithmetic shift right (rounding towards minus
infinity). ``sat16(v)`` clamps ``v`` to [-32768, 32767] and ``sat18(v)`` to
[-131072, 131071]. ``cmul(a, b)`` is the complex product
``(a.re*b.re - a.im*b.im, a.re*b.im + a.im*b.re)`` on exact integers.
Unless stated otherwise every intermediate value is an exact integer, so the
widths chosen by the implementation never change a result.

2. Ports
========

2.1 Port list
-------------

The ports of ``hld_dfe_top`` are listed in the table below. Per-path buses
are packed with path 0 in the least significant slice.

+--------------------------+-----+-------+--------------------------------------------+
| Port                     | Dir | Width | Description                                |
+==========================+=====+=======+============================================+
| ``clk``                  | in  | 1     | Clock, 368.64 MHz                          |
+--------------------------+-----+-------+--------------------------------------------+
| ``rst_n``                | in  | 1     | Synchronous reset, active low              |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axis_tx_tvalid``     | in  | 4     | Input stream valid, one bit per path       |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axis_tx_tready``     | out | 4     | Input stream ready                         |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axis_tx_tdata``      | in  | 128   | 32 bits per path: ``[15:0]`` I,            |
|                          |     |       | ``[31:16]`` Q                              |
+--------------------------+-----+-------+--------------------------------------------+
| ``m_axis_dac_tvalid``    | out | 4     | DAC stream valid                           |
+--------------------------+-----+-------+--------------------------------------------+
| ``m_axis_dac_tready``    | in  | 4     | DAC stream ready                           |
+--------------------------+-----+-------+--------------------------------------------+
| ``m_axis_dac_tdata``     | out | 256   | 64 bits per path: ``[15:0]`` I0,           |
|                          |     |       | ``[31:16]`` Q0, ``[47:32]`` I1,            |
|                          |     |       | ``[63:48]`` Q1. Sample 0 is the earlier.   |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axis_obs_tvalid``    | in  | 1     | Observation stream valid                   |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axis_obs_tready``    | out | 1     | Observation stream ready                   |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axis_obs_tdata``     | in  | 64    | Two observed samples, packed as the DAC    |
|                          |     |       | stream                                     |
+--------------------------+-----+-------+--------------------------------------------+
| ``obs_path_sel``         | out | 2     | Path whose PA output the observation       |
|                          |     |       | switch must select                         |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_awaddr``        | in  | 16    | AXI4-Lite write address (byte address)     |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_awprot``        | in  | 3     | Ignored                                    |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_awvalid``       | in  | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_awready``       | out | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_wdata``         | in  | 32    |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_wstrb``         | in  | 4     | Ignored, every write is a full word        |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_wvalid``        | in  | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_wready``        | out | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_bresp``         | out | 2     | OKAY (0) or SLVERR (2)                     |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_bvalid``        | out | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_bready``        | in  | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_araddr``        | in  | 16    | AXI4-Lite read address (byte address)      |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_arprot``        | in  | 3     | Ignored                                    |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_arvalid``       | in  | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_arready``       | out | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_rdata``         | out | 32    |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_rresp``         | out | 2     | OKAY (0) or SLVERR (2)                     |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_rvalid``        | out | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``s_axil_rready``        | in  | 1     |                                            |
+--------------------------+-----+-------+--------------------------------------------+
| ``irq``                  | out | 1     | Level interrupt, OR of ``IRQ_STATUS``      |
+--------------------------+-----+-------+--------------------------------------------+

All outputs are driven from registers, some through one gate with a reset
register of the same block (``irq`` is one OR gate after registers). No
output depends combinationally on an input.

2.2 Sample formats
------------------

Every sample is a pair of two's complement 16-bit integers, full scale
+/-32768. The AXI4-Stream ports carry no ``tlast``, ``tkeep`` or ``tuser``.

3. Clock, reset and flow control
================================

3.1 Resets
----------

There are three resets. Their reach is given in the table below.

+-------------------+--------------------------+--------------------------------------+
| Reset             | Source                   | What it clears                       |
+===================+==========================+======================================+
| ``rst_n``         | Port, synchronous,       | Every register of the block. All     |
|                   | active low               | banks become invalid and every       |
|                   |                          | register returns to its reset value. |
+-------------------+--------------------------+--------------------------------------+
| Path reset        | ``PATH_CTRL.RESET`` of   | The path pipeline (every position    |
|                   | one path, held while 1   | becomes an empty sample), the input  |
|                   |                          | and output slices, the pulse         |
|                   |                          | generators of both stages, the       |
|                   |                          | sample index, the boundary counter,  |
|                   |                          | the swap drain count and the path    |
|                   |                          | counters. A pending carrier commit   |
|                   |                          | is cancelled and the bank it was     |
|                   |                          | building becomes null.               |
+-------------------+--------------------------+--------------------------------------+
| Engine reset      | ``CTRL.ENGINE_RESET``,   | The current job, the scheduler and   |
|                   | held while 1             | health run-time state and the        |
|                   |                          | observation capture.                 |
+-------------------+--------------------------+--------------------------------------+

A path reset keeps the path's configuration, its shadow carrier settings,
the active pulse bank, both predistortion banks with their valid flags, the
predistortion bank select and an armed swap. An engine reset keeps the
coefficient store, the configuration and every path's banks.

A path is held in reset from the clock after the write of 1 to
``PATH_CTRL.RESET`` is performed up to and including the clock in which the
write of 0 is performed. The path does not advance in these clocks. Register
writes, bank loads and swap requests of the path are served during its
reset as the table below gives.

+------------------------------------+------------------------------------------------+
| Request during a path reset        | Outcome                                        |
+====================================+================================================+
| Inactive predistortion bank write  | Judged and written as outside the reset. The   |
| by software or the engine          | reset clears the drain count, so only an armed |
|                                    | swap or the mode refuses it                    |
+------------------------------------+------------------------------------------------+
| Engine load (section 6.5) that     | Completes unchanged, every write lands in the  |
| starts, ends or runs whole inside  | inactive bank. The engine arms the swap at the |
| the reset                          | end of the solve slot as usual                 |
+------------------------------------+------------------------------------------------+
| Swap armed before or during the    | Stays armed and takes the first boundary beat  |
| reset, by software or the engine   | after the reset, counted by the boundary rule  |
|                                    | of section 4.4 from ``c = 0``                  |
+------------------------------------+------------------------------------------------+
| Engine job whose swap waits for    | Completes when the swap takes effect, with a   |
| that boundary beat                 | deadline miss when this is in a slot later     |
|                                    | than its deadline (section 6.1)                |
+------------------------------------+------------------------------------------------+
| Capture of the path                | Section 6.2                                    |
+------------------------------------+------------------------------------------------+
| Write of 1 to ``CFR_COMMIT``       | Accepted and cancelled at once. The bank it    |
|                                    | would build becomes null, ``SWITCH_INDEX``     |
|                                    | reads 512 and no switch follows                |
+------------------------------------+------------------------------------------------+
| Shadow carrier or threshold write  | Accepted. A commit pending when the reset      |
|                                    | begins is cancelled in its first clock         |
+------------------------------------+------------------------------------------------+

The engine is held in reset from the clock after the write of 1 to
``CTRL.ENGINE_RESET`` is performed up to and including the clock in which
the write of 0 is performed. An engine reset alone acts on the engine
outputs, registers and work in flight as the table below gives. The
transmit paths never see it.

+----------------------------------+----------------------------------------------+
| Item                             | Outcome of an engine reset                   |
+==================================+==============================================+
| ``s_axis_obs_tready``            | 0 while the reset is held                    |
+----------------------------------+----------------------------------------------+
| ``obs_path_sel``                 | 0 from the first clock of the reset until    |
|                                  | the first capture after it selects a path    |
+----------------------------------+----------------------------------------------+
| Slot counter, ``ENG_SLOT_INDEX`` | 0. Slot 0 starts in the first clock after    |
|                                  | the reset ends                               |
+----------------------------------+----------------------------------------------+
| Settling, capture, alignment or  | Abandoned. No outcome is written and no      |
| accumulation in flight           | fault, miss or completion is counted         |
+----------------------------------+----------------------------------------------+
| Solve, conversion or LUT load in | Abandoned. No load strobe reaches a path     |
| flight                           | from the first clock of the reset. The       |
|                                  | inactive bank may hold part of a set and is  |
|                                  | not armed. Software owns it while the        |
|                                  | effective mode is OFF                        |
+----------------------------------+----------------------------------------------+
| Solved vector of a job that      | Written whole into the coefficient store,    |
| reached its outcome before the   | and the solve window moves to it as without  |
| reset, still being stored        | the reset (section 5.7)                      |
+----------------------------------+----------------------------------------------+
| Swap armed on a path             | Stays armed and takes effect at the path's   |
|                                  | next boundary beat. The engine does not      |
|                                  | count it as a completion                     |
+----------------------------------+----------------------------------------------+
| Swap that step 1 of section 6.1, | Not armed. The inactive bank keeps its set,  |
| or the end of a job in clock 7   | and software owns it while the effective     |
| of section 6.2, would arm in the | mode is OFF                                  |
| first clock of the reset         |                                              |
+----------------------------------+----------------------------------------------+
| Load end or health judgment in   | Abandoned. The last good vector of the path  |
| the first clock of the reset     | is unchanged (section 5.7)                   |
+----------------------------------+----------------------------------------------+
| Software swap request held by a  | Handed to the path at the clock that section |
| capture                          | 6.2 gives for an engine reset                |
+----------------------------------+----------------------------------------------+
| Effective ``MODE``               | OFF from the second clock of the reset.      |
|                                  | ``MODE_REQ`` is kept and takes effect by the |
|                                  | rule of section 6.8, so an ADAPT path starts |
|                                  | again with its starting vector               |
+----------------------------------+----------------------------------------------+
| ``JOB_STATUS``, ``MIN_SLACK``,   | Reset values. Quarantine and the             |
| ``LAST_NMSE``, ``CAPTURE_INDEX``,| consecutive-fault count are cleared          |
| ``ENG_STATUS``, ``ENG_DELAY``    |                                              |
+----------------------------------+----------------------------------------------+
| ``FAULT_COUNT``, ``MISS_COUNT``, | Kept. Only a write clears them               |
| ``COMPLETE_COUNT``, interrupt    |                                              |
| flags                            |                                              |
+----------------------------------+----------------------------------------------+
| Configuration registers,         | Kept                                         |
| ``GAIN_REF``, coefficient store, |                                              |
| predistortion banks              |                                              |
+----------------------------------+----------------------------------------------+
| Register reads and writes        | Served. Windows read during the reset return |
|                                  | their stored contents                        |
+----------------------------------+----------------------------------------------+

No port accepts a transfer while the logic behind it is in reset:

* from the first clock edge at which ``rst_n`` is sampled low until it is
  sampled high, every ``tready``, ``tvalid``, AXI4-Lite ready and response
  valid is low, and ``irq`` is low;
* during a path reset that path's ``s_axis_tx_tready`` and
  ``m_axis_dac_tvalid`` are low;
* during an engine reset ``s_axis_obs_tready`` is low.

Every port accepts a transfer in the first clock after its reset ends. In
that clock ``s_axis_tx_tready`` is 1, the AXI4-Lite ``awready``,
``wready`` and ``arready`` are 1, and ``s_axis_obs_tready`` is 1.

3.2 Path flow control
---------------------

Each path is one fixed-latency pipeline that moves on a single advance
enable. The input slice and the output slice each hold two entries. For
every clock ``t`` outside a reset of the path, with ``in_count(t)`` and
``out_count(t)`` the slice occupancies at the start of the clock:

* ``s_axis_tx_tready(t) = (in_count(t) < 2)``;
* ``adv(t) = (out_count(t) < 2)``;
* on a clock with ``adv(t) = 1`` the path takes one sample. If
  ``in_count(t) > 0`` it takes the oldest entry of the input slice.
  Otherwise it inserts an empty sample, with both components zero, and the
  path's underflow counter is incremented. A sample accepted at the input in
  clock ``t`` can be taken at the earliest in clock ``t+1``;
* on the same clock the beat leaving the pipeline is written to the output
  slice, unless it is empty. Empty beats are never presented at the DAC
  port;
* ``m_axis_dac_tvalid(t) = (out_count(t) > 0)`` with the oldest entry on
  ``m_axis_dac_tdata``.

The advance enable therefore depends on registered state only, and no
combinational path runs from ``m_axis_dac_tready`` to ``s_axis_tx_tready``.
Only backpressure of the path's own DAC stops a path. Paths never stall
each other.

3.3 Sample index and latency
----------------------------

The samples taken by a path are numbered by the sample index ``s``: the
sample taken in the first advance after a path reset (or ``rst_n``) has
``s = 0`` and each later advance adds one. The index is 32 bits and wraps.
``SAMPLE_INDEX`` reads the index that the next sample taken will get.

The sample with index ``s`` reaches each unit of the path at a fixed
advance count. The table below gives the advance at which it is at the
input of each unit.

+------------------------------+-------------------+-------------------+
| Unit input                   | Advance           | Unit latency      |
+==============================+===================+===================+
| Input register               | ``s``             | 1                 |
+------------------------------+-------------------+-------------------+
| CFR stage 1                  | ``s + 1``         | 45                |
+------------------------------+-------------------+-------------------+
| CFR stage 2                  | ``s + 46``        | 45                |
+------------------------------+-------------------+-------------------+
| Half-band interpolator       | ``s + 91``        | 12                |
+------------------------------+-------------------+-------------------+
| Predistortion actuator       | ``s + 103``       | 16                |
+------------------------------+-------------------+-------------------+
| Output register              | ``s + 119``       | 1                 |
+------------------------------+-------------------+-------------------+
| Output slice (written)       | ``s + 120``       |                   |
+------------------------------+-------------------+-------------------+

With a DAC that is always ready, a sample accepted in clock ``t`` leaves on
the DAC port in clock ``t + 122`` whatever the gaps in the input. This
input-to-DAC latency of 122 clocks is one constant of the design,
identical on all paths, and is unchanged by swaps, carrier commits and
input gaps. The specification's limit is 128 clocks.

An empty sample flows through the path with value zero. Every unit output
that belongs to an empty sample is forced to zero, so neighbouring real
samples see zeros in its place.

3.4 Observation port
--------------------

``s_axis_obs_tready`` is 1 in every clock outside ``rst_n`` and the engine
reset. Observed beats are discarded except inside a capture window
(section 6.2). ``obs_path_sel`` changes in clock 6 of a slot that
dispatches a capture (section 6.2) and to 0 in an engine reset.

4. Transmit path arithmetic
===========================

4.1 Crest reduction stage
-------------------------

Each path has two identical stages in series. A stage sees the sequence
``x(n)`` of its input samples (zeros for empty samples) and produces
``y(n)``. The stage uses the threshold ``A`` (15 bits, unsigned) of the
pulse bank selected for the sample (section 4.2). ``A = 0`` or a null bank
disables peak detection for that sample.

Peak detection. With ``p(n) = x.re(n)^2 + x.im(n)^2``, sample ``n`` is a
peak when all of the following hold:

* ``p(n) > A*A``;
* ``p(n) >= p(n-1)``;
* ``p(n) > p(n+1)``.

Samples before the first sample after a path reset count as zero.

Excess. The excess ``e`` of a peak is computed at scale 4 (two fraction
bits) by a 16-iteration CORDIC that needs no divider. With ``I``, ``Q`` the
components of ``x(n)``:

1. ``X = 4*I``, ``Y = 4*Q``, ``U = (A*39797 + 2^13) >> 14``, ``V = 0``.
   39797 is ``round(2^16 / K)`` with ``K`` the gain of 16 iterations.
2. If ``X < 0``: ``X = -X``, ``Y = -Y`` and ``neg = 1``, else ``neg = 0``.
3. For ``i = 0 .. 15``, using the values from before the iteration on the
   right-hand side:

   * if ``Y >= 0``: ``X += Y >>> i``, ``Y -= X >>> i``,
     ``U -= V >>> i``, ``V += U >>> i``;
   * else: ``X -= Y >>> i``, ``Y += X >>> i``, ``U += V >>> i``,
     ``V -= U >>> i``.

4. If ``neg = 1``: ``U = -U``, ``V = -V``.
5. ``e = (4*I - U, 4*Q - V)``.

``(U, V)`` approximates ``4*A*x/|x|``, so ``x - e/4`` lies on the
threshold circle.

Pulse pool. The stage has 8 pulse generators numbered 0 to 7. Peaks are
taken in sample order. A generator allocated to the peak at sample ``n0``
is busy for the peaks at ``n0+1`` to ``n0+47`` and free again for a peak at
``n0+48`` or later. Each peak is given to the lowest-numbered free
generator and the stage's pulse counter is incremented. The generator
latches the pulse bank of the peak sample and contributes
``cmul(e, P[m - n0 + 24])`` to the output samples ``m = n0-24 .. n0+23``.
The pulse or clip of the peak at sample ``n`` is counted in the advance in
which sample ``n + 15`` enters the stage. When all 8 generators are busy the
peak is clipped: ``cmul(e, (65536, 0))``
is subtracted from sample ``n0`` alone and the stage's clip counter is
incremented.

Output. With ``S(m)`` the sum of all contributions to sample ``m``:

``y(m) = sat16(((x(m) << 18) - S(m) + 2^17) >>> 18)`` per component,

and ``y(m) = 0`` when sample ``m`` is empty.

4.2 Pulse table and carrier commit
----------------------------------

Each path has two pulse banks. A bank holds the pulse ``P[k]``,
``k = 0 .. 47``, as 18-bit I and Q at scale ``2^16`` (``P[24] = 65536``),
the two stage thresholds and a null flag. Both stages of the path read the
same banks. After ``rst_n`` both banks are null.

Software writes the shadow settings of section 5.5 (thresholds, two carriers
each with enable, frequency word ``F``, budget weight ``b`` and a
prototype ``hp[0..24]``) and then writes ``CFR_COMMIT``. With ``s_c`` the
value of ``SAMPLE_INDEX`` in the clock of the commit write, the switch
sample is ``s_sw = s_c + 512``, which ``SWITCH_INDEX`` reports. Peaks whose
sample index is ``s_sw`` or later, in either stage, use the new bank, and
all earlier peaks use the old one (indices compared as
``(s - s_sw) >= 0`` in 32-bit two's complement). The threshold of each
stage also comes from the bank selected by the sample's index.

The new bank is computed from the shadow settings as follows. Carrier ``c``
takes part when its enable is 1.

1. ``D = sum over enabled c of b_c * hp_c[0]`` (``hp`` signed 16-bit,
   ``b`` unsigned 16-bit). If no carrier is enabled or ``D <= 0`` the bank
   is null.
2. ``W_c = min(2^32 - 1, floor(b_c * 2^32 / D))``.
3. For ``k = 0 .. 47`` with ``d = k - 24``: ``h_c = hp_c[|d|]``, phase
   ``ph = (F_c * d) mod 2^16``, table index ``i = ((ph + 128) >> 8) mod 256``
   and

   ``P[k].re = sat18((sum over enabled c of W_c*h_c*COS[i_c] + 2^30) >>> 31)``

   ``P[k].im = sat18((sum over enabled c of W_c*h_c*SIN[i_c] + 2^30) >>> 31)``.

4. ``P[24]`` is then set to ``(65536, 0)``.

Software sets the budget weight of a carrier to its EVM budget in units of
0.001 % (3500 for a 3.5 % budget). The pulse then places the cancellation
noise in the carriers in proportion to their budgets, and the programmed
budget of carrier ``c`` is ``b_c / 1000`` percent.

``COS[i] = round(32767*cos(2*pi*i/256))`` and
``SIN[i] = round(32767*sin(2*pi*i/256))``. The carrier centre frequency is
``F * 368.64 MHz / 2^16``.

A commit is pending from the clock after its write is performed up to and
including the advance that takes sample ``s_sw - 1``, the last sample that
uses the old bank. That advance is the switch clock. The active bank
changes at its end, and ``SAMPLE_INDEX`` reads ``s_sw`` from the next
clock. While the path does not advance the commit stays pending. A second
commit and any write to a shadow carrier or threshold register are refused
with SLVERR while a commit is pending, the switch clock included. Such a
write performed in the clock after the switch clock, the first in which
``SAMPLE_INDEX`` reads ``s_sw``, is accepted. The new bank is complete
before the switch clock and is built from the shadow settings of its commit
alone, so a shadow write accepted after the switch is used by the next
commit only.

The narrowest supported carrier is 40 MHz. A carrier disabled while its
pulses are in flight leaves those pulses unchanged, because each generator
keeps the bank it started with.

4.3 Half-band interpolator
--------------------------

The interpolator maps the stage-2 output ``x`` to one beat per sample with
two lanes:

``lane0(s) = x(s)``

``lane1(s) = sat16((sum over j = 0..5 of c_j*(x(s-j) + x(s+1+j)) + 2^16) >>> 17)``

with the coefficients in the table below. Both lanes are zero for an empty
sample.

+-----+---------+
| j   | ``c_j`` |
+=====+=========+
| 0   | 82377   |
+-----+---------+
| 1   | -24393  |
+-----+---------+
| 2   | 11479   |
+-----+---------+
| 3   | -5541   |
+-----+---------+
| 4   | 2387    |
+-----+---------+
| 5   | -773    |
+-----+---------+

The passband reaches 140 MHz with 0.08 dB ripple and the image is at least
44 dB down.

4.4 Predistortion actuator
--------------------------

The actuator works on the DAC-rate sequence ``u(2s) = lane0(s)``,
``u(2s+1) = lane1(s)``. Each of its two banks holds, for 8 terms
``t = 0 .. 7``, an enable ``en_t``, a signal delay ``m_t`` and an envelope
delay ``l_t`` (each 0 to 3 DAC samples) and a 64-entry table ``LUT_t`` of
18-bit I and Q at scale ``2^16``. With ``idx(n) = min(63, isqrt((u.re(n)^2 +
u.im(n)^2) >> 18))``, the output sample ``n`` of beat ``s`` is

``v(n) = sat16((sum over t with en_t = 1 of cmul(u(n - m_t), LUT_t[idx(n - l_t)]) + 2^15) >>> 16)``

where every term, delay and enable come from the bank selected for beat
``s``. When the selected bank is not valid, ``v(n) = u(n)``. The DAC beat
carries ``v(2s)`` as sample 0 and ``v(2s+1)`` as sample 1.

Bank select and swap. A swap, once armed, takes effect at the first
boundary beat that enters the actuator while it is armed. That beat and all
later beats use the other bank, which becomes valid, and the swap is no
longer armed. The bank select travels with the beats, so both lanes and
every term of one beat use one bank. ``SWAP_INDEX`` reports the sample
index of the swap beat. A swap beat that entered in advance ``a < 103``
after a path reset (or ``rst_n``) reports ``a - 103`` modulo 2^32.

Boundary rule. A boundary counter ``c`` is 0 after a path reset. On every
advance the beat at the actuator input is a boundary beat when
``c = BOUNDARY_OFFSET``, and then ``c`` becomes 0 if ``c = PERIOD - 1``
and ``c + 1`` otherwise. A ``BOUNDARY_PERIOD`` of 0 acts as 1. With an
offset not below the period no beat is a boundary. A write to
``BOUNDARY_PERIOD`` or ``BOUNDARY_OFFSET`` sets ``c`` to 0 for the next
advance. The beat of sample ``s`` enters the actuator at advance
``s + 103``, so with no such write since the path reset it is a boundary
beat when ``(s + 103) mod PERIOD = BOUNDARY_OFFSET``.

Writes to the inactive bank. ``DPD_TERM_CFG`` and the LUT window always
address the inactive bank. They are refused with SLVERR from the clock in
which a swap is armed up to and including the clock of the 16th advance
after the swap beat entered the actuator, because beats still in the
actuator read the old bank until then (``PATH_STATUS.DPD_WRITE_BLOCKED``).
A path reset clears this drain count but not an armed swap. While the path
is in ADAPT mode (section 6) these writes and a write of 1 to ``SWAP_REQ``
are refused too.

5. Register interface
=====================

5.1 AXI4-Lite behaviour
-----------------------

The slave has one outstanding transaction per channel. Write address and
write data are accepted independently, in either order and with any
valid-to-ready timing. ``awready`` is 1 while no write address is held,
and ``wready`` while no write data is held. When the later of the AW and
W handshakes is in clock ``h``, the write is performed in clock ``h + 1``
and ``bvalid`` rises in clock ``h + 2``. Address and data are released by
the B handshake. ``arready`` is 1 while no read is in progress, and
``rvalid`` rises two clocks after the AR handshake, with the data sampled
one clock after the handshake. A write and a read in progress together
are independent and their order of effect is free, except that a read
sampled in the clock in which a write is performed returns the old value.

Every access is a full 32-bit word, and the two low address bits are
ignored. An access to an unmapped address, a read of a write-only window,
a write to a read-only register and every refused write of this document
get SLVERR. A refused write changes nothing. Reserved bits read 0 and
writes to them are ignored.

Status fields, indices, counters and interrupt flags follow the path state
with a delay of at most 3 clocks. A read sampled within 3 clocks of an event
may or may not include it, and tests read them after the traffic that
causes the event has stopped for longer than that. The clear and
write-one-to-clear rules of section 5.2 apply in the clock in which the
event reaches the register.

5.2 Access types
----------------

The access types used in the map are defined in the table below.

+-------+---------------------------------------------------------------+
| Type  | Meaning                                                       |
+=======+===============================================================+
| RW    | Read and write                                                |
+-------+---------------------------------------------------------------+
| RO    | Read only. A write gets SLVERR.                               |
+-------+---------------------------------------------------------------+
| RC    | Read-only counter, 32 bits, saturating at 0xFFFFFFFF. Any     |
|       | write clears it. An event in the clock of the clearing write  |
|       | is counted, so the counter then reads 1.                      |
+-------+---------------------------------------------------------------+
| W1C   | Write 1 to clear. A new event in the clock of the clearing    |
|       | write sets the bit again, so the event is never lost.         |
+-------+---------------------------------------------------------------+
| WO    | Command, write only. Reads return 0 with OKAY.                |
+-------+---------------------------------------------------------------+
| WW    | Write-only window. A read gets SLVERR.                        |
+-------+---------------------------------------------------------------+

5.3 Address map
---------------

The 64 KiB address space is divided as the table below shows.

+-------------------+------------------------------------------+
| Range             | Contents                                 |
+===================+==========================================+
| 0x0000 - 0x00FF   | Global registers                         |
+-------------------+------------------------------------------+
| 0x0100 - 0x0FFF   | Adaptation engine registers              |
+-------------------+------------------------------------------+
| 0x1000 - 0x1FFF   | Path 0                                   |
+-------------------+------------------------------------------+
| 0x2000 - 0x2FFF   | Path 1                                   |
+-------------------+------------------------------------------+
| 0x3000 - 0x3FFF   | Path 2                                   |
+-------------------+------------------------------------------+
| 0x4000 - 0x4FFF   | Path 3                                   |
+-------------------+------------------------------------------+
| 0x8000 - 0xBFFF   | Engine read windows                      |
+-------------------+------------------------------------------+

Every address not listed in section 5.4 to 5.7 is unmapped.

5.4 Global registers
--------------------

The global registers are listed in the table below.

+--------+------------------+------+-------------+------------------------------------+
| Offset | Name             | Type | Reset       | Fields                             |
+========+==================+======+=============+====================================+
| 0x0000 | ``ID``           | RO   | 0x484C4446  | Block identifier ("HLDF")          |
+--------+------------------+------+-------------+------------------------------------+
| 0x0004 | ``VERSION``      | RO   | 0x00010000  | [31:16] major, [15:0] minor        |
+--------+------------------+------+-------------+------------------------------------+
| 0x0008 | ``CTRL``         | RW   | 0           | [0] ``ENGINE_RESET``               |
+--------+------------------+------+-------------+------------------------------------+
| 0x0010 | ``IRQ_STATUS``   | W1C  | 0           | ``IRQ_RAW & IRQ_ENABLE``. Writing  |
|        |                  |      |             | 1 clears the event flag in         |
|        |                  |      |             | ``IRQ_RAW``                        |
+--------+------------------+------+-------------+------------------------------------+
| 0x0014 | ``IRQ_ENABLE``   | RW   | 0           | One enable per event bit           |
+--------+------------------+------+-------------+------------------------------------+
| 0x0018 | ``IRQ_RAW``      | RO   | 0           | Sticky event flags                 |
+--------+------------------+------+-------------+------------------------------------+

The interrupt event bits are given in the table below. Bit ``4*k + p``
belongs to path ``p``. A flag is set by the event and cleared only by a
write of 1 to ``IRQ_STATUS``, whether or not it is enabled. ``irq`` is 1
while any bit of ``IRQ_STATUS`` is 1.

+---------+-------------------+-----------------------------------------------+
| Bits    | Name              | Event                                         |
+=========+===================+===============================================+
| [3:0]   | ``SWAP_DONE``     | A predistortion swap took effect              |
+---------+-------------------+-----------------------------------------------+
| [7:4]   | ``CFR_SWITCH``    | A carrier commit reached its switch sample    |
+---------+-------------------+-----------------------------------------------+
| [11:8]  | ``CFR_CLIP``      | A peak was clipped in either stage            |
+---------+-------------------+-----------------------------------------------+
| [15:12] | ``UNDERFLOW``     | An empty sample was inserted                  |
+---------+-------------------+-----------------------------------------------+
| [19:16] | ``JOB_FAULT``     | An adaptation job ended with a fault          |
+---------+-------------------+-----------------------------------------------+
| [23:20] | ``QUARANTINE``    | The path was quarantined                      |
+---------+-------------------+-----------------------------------------------+
| [27:24] | ``DEADLINE_MISS`` | A deadline miss was counted                   |
+---------+-------------------+-----------------------------------------------+

5.5 Path registers
------------------

The registers of path ``p`` sit at ``0x1000 * (p + 1)`` plus the offsets
in the table below.

+---------------+-----------------------+------+-------+--------------------------------------+
| Offset        | Name                  | Type | Reset | Fields                               |
+===============+=======================+======+=======+======================================+
| 0x000         | ``PATH_CTRL``         | RW   | 0     | [0] ``RESET``, holds the path reset  |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x004         | ``PATH_STATUS``       | RO   | 0     | See the field table below            |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x008         | ``SWAP_REQ``          | WO   |       | [0] write 1 to arm a swap            |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x00C         | ``BOUNDARY_PERIOD``   | RW   | 1     | [23:0] boundary period in beats      |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x010         | ``BOUNDARY_OFFSET``   | RW   | 0     | [23:0] boundary offset in beats      |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x014         | ``SAMPLE_INDEX``      | RO   | 0     | Index of the next sample taken       |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x018         | ``SWAP_INDEX``        | RO   | 0     | Sample index of the last swap beat   |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x01C         | ``SWITCH_INDEX``      | RO   | 0     | ``s_sw`` of the last accepted commit |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x020         | ``UNDERFLOW_COUNT``   | RC   | 0     | Empty samples inserted               |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x024         | ``CFR1_PULSE_COUNT``  | RC   | 0     | Stage 1 generator allocations        |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x028         | ``CFR1_CLIP_COUNT``   | RC   | 0     | Stage 1 clipped peaks                |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x02C         | ``CFR2_PULSE_COUNT``  | RC   | 0     | Stage 2 generator allocations        |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x030         | ``CFR2_CLIP_COUNT``   | RC   | 0     | Stage 2 clipped peaks                |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x040         | ``CFR_THRESH1``       | RW   | 0     | [14:0] stage 1 threshold ``A``,      |
|               |                       |      |       | shadow                               |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x044         | ``CFR_THRESH2``       | RW   | 0     | [14:0] stage 2 threshold, shadow     |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x048         | ``CFR_COMMIT``        | WO   |       | [0] write 1 to commit the shadow     |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x050 + 16c   | ``CAR_CTRL[c]``       | RW   | 0     | [0] ``ENABLE``, shadow               |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x054 + 16c   | ``CAR_FREQ[c]``       | RW   | 0     | [15:0] frequency word ``F``, signed, |
|               |                       |      |       | shadow                               |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x058 + 16c   | ``CAR_WEIGHT[c]``     | RW   | 0     | [15:0] budget weight ``b``, shadow   |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x100 + 128c  | ``CAR_PROTO[c][k]``   | RW   | 0     | [15:0] ``hp_c[k]``, signed,          |
| + 4k          |                       |      |       | ``k = 0 .. 24``, shadow              |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x200 + 4t    | ``DPD_TERM_CFG[t]``   | RW   | 0     | Inactive bank, term ``t``: [0]       |
|               |                       |      |       | ``EN``, [2:1] ``SIG_DELAY``, [4:3]   |
|               |                       |      |       | ``ENV_DELAY``                        |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x240         | ``DPD_LUT_STAGE``     | RW   | 0     | [17:0] I part of the next LUT write, |
|               |                       |      |       | read back zero-extended              |
+---------------+-----------------------+------+-------+--------------------------------------+
| 0x800 + 256t  | ``DPD_LUT[t][i]``     | WW   |       | [17:0] Q part. The write stores      |
| + 4i          |                       |      |       | ``(DPD_LUT_STAGE, Q)`` as entry      |
|               |                       |      |       | ``i`` of term ``t`` of the inactive  |
|               |                       |      |       | bank                                 |
+---------------+-----------------------+------+-------+--------------------------------------+

``c`` is the carrier (0 or 1), ``t`` the term (0 to 7) and ``i`` the LUT
entry (0 to 63). Signed fields read back sign-extended to 32 bits.
``DPD_TERM_CFG`` reads the inactive bank. The fields of ``PATH_STATUS``
are given in the table below.

+-------+-----------------------+----------------------------------------------+
| Bit   | Name                  | Meaning                                      |
+=======+=======================+==============================================+
| 0     | ``RESET_ACTIVE``      | The path is held in reset                    |
+-------+-----------------------+----------------------------------------------+
| 1     | ``DPD_BANK``          | Bank selected for new beats                  |
+-------+-----------------------+----------------------------------------------+
| 2     | ``DPD_VALID``         | The selected bank is valid                   |
+-------+-----------------------+----------------------------------------------+
| 3     | ``SWAP_ARMED``        | A swap is armed                              |
+-------+-----------------------+----------------------------------------------+
| 4     | ``DPD_WRITE_BLOCKED`` | A swap is armed or its drain of section 4.4  |
|       |                       | runs. ADAPT refuses the writes as well,      |
|       |                       | which ``MODE`` shows                         |
+-------+-----------------------+----------------------------------------------+
| 5     | ``CFR_BANK``          | Pulse bank of the latest switch              |
+-------+-----------------------+----------------------------------------------+
| 6     | ``CFR_ACTIVE``        | That bank is not null                        |
+-------+-----------------------+----------------------------------------------+
| 7     | ``COMMIT_PENDING``    | A carrier commit is pending                  |
+-------+-----------------------+----------------------------------------------+
| 9:8   | ``MODE_REQ``          | Requested adaptation mode                    |
+-------+-----------------------+----------------------------------------------+
| 11:10 | ``MODE``              | Effective adaptation mode                    |
+-------+-----------------------+----------------------------------------------+

A write of 1 to ``SWAP_REQ`` while a swap is armed is refused with
SLVERR. A write of 0 to ``SWAP_REQ`` or ``CFR_COMMIT`` is accepted and has
no effect, in every state. ``DPD_LUT_STAGE``, ``BOUNDARY_PERIOD`` and
``BOUNDARY_OFFSET`` may be written at any time, and a write to them is
never refused.

5.6 Adaptation engine registers
-------------------------------

The engine registers are given in the table below. Per-path engine
registers sit at ``0x0200 + 0x40*p`` plus the offset.

+------------------+-----------------------+------+--------+----------------------------------+
| Offset           | Name                  | Type | Reset  | Fields                           |
+==================+=======================+======+========+==================================+
| 0x0100           | ``ENG_SLOT_LEN``      | RW   | 180000 | [19:0] slot length in clocks,    |
|                  |                       |      |        | with the minimum of section 6.1  |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0104           | ``ENG_SETTLE``        | RW   | 256    | [11:0] observed beats discarded  |
|                  |                       |      |        | after a switch, at most 2048     |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0108           | ``ENG_OBS_OFFSET``    | RW   | 64     | [11:0] observed capture start,   |
|                  |                       |      |        | beats after the transmit start,  |
|                  |                       |      |        | at most 2048                     |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x010C           | ``ENG_NUM_BASIS``     | RW   | 0      | [5:0] basis functions, 0 to 32   |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0110           | ``ENG_MU``            | RW   | 0x8000 | [15:0] step ``mu``, scale 2^15   |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0114           | ``ENG_LAMBDA``        | RW   | 0      | [15:0] regularization, scale     |
|                  |                       |      |        | 2^-16 of the equilibrated unit   |
|                  |                       |      |        | diagonal                         |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0118           | ``ENG_FAULT_LIMIT``   | RW   | 4      | [7:0] consecutive faults to      |
|                  |                       |      |        | quarantine, 0 never quarantines  |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x011C           | ``ENG_NMSE_MARGIN``   | RW   | 0x300  | [15:0] divergence margin, dB     |
|                  |                       |      |        | scale 2^-8                       |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0120           | ``ENG_NMSE_CEILING``  | RW   | 0xF600 | [15:0] NMSE ceiling, signed dB   |
|                  |                       |      |        | scale 2^-8                       |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0124           | ``ENG_OBS_POWER_MIN`` | RW   | 0x100  | [15:0] minimum observed segment  |
|                  |                       |      |        | mean power, upper bits           |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0128           | ``ENG_SAT_LIMIT``     | RW   | 8      | [9:0] saturated observed samples |
|                  |                       |      |        | allowed per segment              |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x012C           | ``ENG_CORR_MIN``      | RW   | 0x4000 | [15:0] minimum normalized        |
|                  |                       |      |        | correlation peak, scale 2^-16    |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0130           | ``ENG_TX_POWER_MIN``  | RW   | 0x40   | [15:0] transmit segment power    |
|                  |                       |      |        | below which a capture has no     |
|                  |                       |      |        | signal                           |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0134           | ``ENG_STATUS``        | RO   | 0      | [1:0] path in capture, [2]       |
|                  |                       |      |        | capture busy, [4:3] path in      |
|                  |                       |      |        | solve, [5] solve busy, [7:6]     |
|                  |                       |      |        | path of the last solve, [13:8]   |
|                  |                       |      |        | ``Hr`` of the last accumulation  |
|                  |                       |      |        | (section 6.4)                    |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0138           | ``ENG_SLOT_INDEX``    | RO   | 0      | Slots since the engine reset     |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0180 + 4j      | ``ENG_BASIS[j]``      | RW   | 0      | [2:0] term, [5:3] power,         |
|                  |                       |      |        | ``j = 0 .. 31``                  |
+------------------+-----------------------+------+--------+----------------------------------+
| 0x0140 + 4t      | ``ENG_TERM_CFG[t]``   | RW   | 0      | [2:1] ``SIG_DELAY``, [4:3]       |
|                  |                       |      |        | ``ENV_DELAY`` of term ``t`` in   |
|                  |                       |      |        | the sets the engine loads        |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x00            | ``MODE``              | RW   | 0      | [1:0] 0 OFF, 1 MONITOR, 2 ADAPT  |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x04            | ``JOB_PERIOD``        | RW   | 4      | [7:0] period in slots            |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x08            | ``JOB_DEADLINE``      | RW   | 4      | [7:0] relative deadline, slots   |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x0C            | ``JOB_PHASE``         | RW   | p      | [7:0] phase in slots             |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x10            | ``JOB_STATUS``        | RO   | 0      | [3:0] last outcome, [4]          |
|                  |                       |      |        | quarantined, [15:8] consecutive  |
|                  |                       |      |        | faults                           |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x14            | ``FAULT_COUNT``       | RC   | 0      | Jobs ended with a fault          |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x18            | ``MISS_COUNT``        | RC   | 0      | Deadline misses                  |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x1C            | ``MIN_SLACK``         | RO   | 0x7F   | [7:0] minimum slack, signed,     |
|                  |                       |      |        | slots                            |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x20            | ``LAST_NMSE``         | RO   | 0      | [15:0] signed dB, scale 2^-8     |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x24            | ``CAPTURE_INDEX``     | RO   | 0      | Sample index of the last capture |
|                  |                       |      |        | start                            |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x28            | ``QUARANTINE_CLEAR``  | WO   |        | [0] write 1 to clear quarantine  |
|                  |                       |      |        | and the consecutive-fault count  |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x2C            | ``GAIN_REF``          | RW   | 0x8000 | [15:0] loop gain magnitude       |
|                  |                       |      |        | reference, scale 2^-15, 0 means  |
|                  |                       |      |        | latch at the first ADAPT capture |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x30            | ``COMPLETE_COUNT``    | RC   | 0      | Jobs completed                   |
+------------------+-----------------------+------+--------+----------------------------------+
| +0x34            | ``ENG_DELAY``         | RO   | 0      | [10:0] held loop delay ``DH``,   |
|                  |                       |      |        | 1/32 sample, [16] ``HELD``       |
+------------------+-----------------------+------+--------+----------------------------------+

The job outcome codes are 0 none, 1 committed, 2 rolled back, 3 capture
gap, 4 feedback loss, 5 saturation, 6 alignment, 7 solver, 8 conversion,
9 overrun, 10 no signal, 11 dropped. A MONITOR job without a fault and the
job that loads the starting vector report committed. ``MIN_SLACK``,
``LAST_NMSE``, ``ENG_NMSE_CEILING``, the coefficient store and the vector
windows of section 5.7 are signed and read back sign-extended. Bits [5:0]
of ``ENG_STATUS`` show unit activity for diagnosis only. Bits [7:6] give
the path of the last solve, where the conversion of a starting vector
counts as a solve. MONITOR jobs and other jobs that do not solve leave
bits [13:8] unchanged.

A job that solves ends the work of its dispatch slot in clock ``e + 13,628
+ C(N)`` of the slot (section 6.3), where the capture end ``e`` lies near
clock 2,400 for a path that flows without gaps at the reset values of
``ENG_SETTLE`` and ``ENG_OBS_OFFSET``. This is about clock 28,000 at 1 basis
function, 52,000 at 8 and 157,000 at 32. ``ENG_SLOT_LEN`` must cover it, or
every job ends as an overrun.

Every write to a configuration register of the engine is accepted with
OKAY at any time, and a read returns the value last written. The engine
takes each register in a fixed clock, given in the table below, and work
that has taken a value keeps it until it ends, whatever is written in the
meantime. A job of slot ``t`` takes the job configuration in clock 5 of
``t``, its capture start of section 6.2, so writes performed up to and
including clock 4 count for it. It keeps that configuration through its
solve, conversion and load in slot ``t + 1``, while the job dispatched in
``t + 1`` runs with the values written since. A job that converts the
starting vector takes it in the same clock.

+------------------------------------+-------------------------------+----------------------------+
| Registers                          | Taken                         | Kept until                 |
+====================================+===============================+============================+
| ``ENG_SLOT_LEN``                   | Clock 0 of every slot, as the | The end of the slot        |
|                                    | length of that slot           |                            |
+------------------------------------+-------------------------------+----------------------------+
| ``ENG_SETTLE``,                    | Clock 5 of the dispatch slot  | The end of the capture     |
| ``ENG_OBS_OFFSET``,                |                               |                            |
| ``ENG_OBS_POWER_MIN``,             |                               |                            |
| ``ENG_SAT_LIMIT``,                 |                               |                            |
| ``ENG_TX_POWER_MIN``               |                               |                            |
+------------------------------------+-------------------------------+----------------------------+
| Job configuration:                 | Clock 5 of the dispatch slot  | The end of the job, its    |
| ``ENG_NUM_BASIS``, ``ENG_BASIS``,  |                               | solve slot included        |
| ``ENG_TERM_CFG``, ``ENG_MU``,      |                               |                            |
| ``ENG_LAMBDA``, ``ENG_CORR_MIN``,  |                               |                            |
| ``ENG_NMSE_MARGIN``,               |                               |                            |
| ``ENG_NMSE_CEILING``,              |                               |                            |
| ``ENG_FAULT_LIMIT``                |                               |                            |
+------------------------------------+-------------------------------+----------------------------+
| ``JOB_PERIOD``, ``JOB_PHASE``      | Clock 3 of slot ``t``, for    | The release test of that   |
|                                    | the release at the boundary   | boundary                   |
|                                    | of slot ``t + 1`` (slot 0 in  |                            |
|                                    | section 6.1)                  |                            |
+------------------------------------+-------------------------------+----------------------------+
| ``JOB_DEADLINE``                   | Clock 2, by a job released in | The end of the job         |
|                                    | that clock                    |                            |
+------------------------------------+-------------------------------+----------------------------+

``MODE``, ``GAIN_REF`` and ``QUARANTINE_CLEAR`` act by the rules of
sections 6.8, 6.3 and 6.6.

5.7 Engine windows
------------------

The windows of the engine are listed in the table below.

+-------------------------+------+-------------------------------------------+
| Range                   | Type | Contents                                  |
+=========================+======+===========================================+
| 0x0400 + 0x100p + 8j    | RW   | Coefficient store, starting vector of     |
| (+0 re, +4 im)          |      | path ``p``, basis ``j``, signed 24-bit,   |
|                         |      | scale 2^-16. Writes refused in ADAPT.     |
|                         |      | Reset value 0, so every word reads 0 and  |
|                         |      | loads as 0 until it is written after      |
|                         |      | ``rst_n``.                                |
+-------------------------+------+-------------------------------------------+
| 0x8000 + 16k            | RO   | Normal equations of the last accumulated  |
| (+0 re, +4 im, +8 exp)  |      | capture, entry ``k = 0 .. 559`` (upper    |
|                         |      | triangle row by row, then ``B``), signed  |
|                         |      | 32-bit mantissas and an unsigned exponent |
+-------------------------+------+-------------------------------------------+
| 0xA400 + 8j             | RO   | Vector ``cn`` of the last solve, signed   |
| (+0 re, +4 im)          |      | 24-bit, scale 2^-16. After a solver fault |
|                         |      | the window is not defined until the next  |
|                         |      | solve or conversion. Entries from the     |
|                         |      | job's ``ENG_NUM_BASIS`` on are not        |
|                         |      | defined.                                  |
+-------------------------+------+-------------------------------------------+
| 0xA800 + 0x100p + 8j    | RO   | Last good vector of path ``p``, signed    |
| (+0 re, +4 im)          |      | 24-bit, scale 2^-16                       |
+-------------------------+------+-------------------------------------------+

Reads of these windows may take up to 64 clocks, so ``rvalid`` rises
between two and 64 clocks after the AR handshake for them. Every other read
keeps the timing of section 5.1.

A starting vector becomes the vector of the solve window when its
conversion ends, also when the conversion ends in a conversion fault. Its
words are written into the store before the conversion starts, so each word
read from the window is of the old or of the new vector. A job whose
solve-slot work is aborted before it reaches its outcome, by the overrun of
section 6.7 or by an engine reset, leaves the solve window unchanged.

The last good vector of a path changes only in two cases. The health
monitor changes it in the dispatch slot of an ADAPT job, between the end
of the capture and the end of the slot, when it judges the capture. A job
that loads the starting vector makes the starting vector the last good
vector in its solve slot, in the clock in which its load ends without a
fault, which is the clock in which ``JOB_STATUS`` takes the committed
outcome. A load that ends with a fault leaves the vector unchanged. A read
of a word of the window in the slot of a change returns the word of the
old or of the new vector, and the words of one vector can therefore come
from both.

When the path leaves ADAPT, the window keeps the last good vector that the
path had in its last ADAPT clock. It is kept through OFF and MONITOR and
through an engine reset, because MONITOR jobs never change it and
coefficient store writes only change the starting vector. When the path
enters ADAPT again, the vector changes at the first load of the starting
vector that ends without a fault. Until the first such load after
``rst_n``, every word of the window reads 0.

To read a whole vector, software reads every word of the window in two
passes, one after the other, and repeats both passes until they agree. The
vector changes at most once in a slot, so two passes that agree return the
old or the new vector whole. This holds while the two passes together take
less than ``ENG_SLOT_LEN`` clocks, which is the case for 64 words at any
slot length that covers the work of section 5.6.

6. Adaptation engine
====================

The engine refreshes the predistortion tables of one path at a time. A job
of path ``p`` captures 4,096 transmit samples at the actuator input of
``p`` and 4,096 observed samples of its PA, aligns them, builds the normal
equations of a least-squares fit, solves them and loads the converted
tables into the inactive bank of ``p``. All arithmetic below is on exact
integers unless a rounding is written.

6.1 Slots and scheduling
------------------------

The engine counts clocks in slots of ``ENG_SLOT_LEN`` clocks. Slot 0 starts
in the first clock after the engine reset (or ``rst_n``) ends, and
``ENG_SLOT_INDEX`` reads the current slot ``t``. Each slot takes its length
from ``ENG_SLOT_LEN`` in its clock 0. A write performed in any clock of slot
``t``, its last clock included, therefore sets the length of slot ``t + 1``,
and a write performed in clock 0 of slot ``t + 1`` sets the length of slot
``t + 2``.

The length taken is the larger of ``ENG_SLOT_LEN`` and 64. A value below
64, 0 included, gives a slot of 64 clocks. The minimum holds the fixed
clocks of a slot and the release test for the next slot, which starts in
clock 3 and needs 34 clocks. The register still reads back the value
written.

Each path has a period ``T``, a relative deadline ``D`` and a phase ``P``
in slots (``JOB_PERIOD``, ``JOB_DEADLINE``, ``JOB_PHASE``). A path whose
effective mode is MONITOR or ADAPT and which is not quarantined releases a
job at every slot ``t = P + k*T`` (``k = 0, 1, ...``) with absolute
deadline ``d = t + D``. A period of 0 releases a job in slot ``P`` only.
The release test of slot 0 takes ``JOB_PHASE`` in the last clock of the
reset, so slot 0 releases the paths whose phase is then 0. At each slot
boundary the scheduler acts in this order:

1. Jobs end. Work of the previous slot that is unfinished is aborted as an
   overrun (section 6.7). A job whose capture checks are still in flight is
   not ended here but in clock 7 of this slot (section 6.2).
2. Jobs are released. The release sees the previous job of the same path
   as it stood after step 1 of this boundary: a job that completed in an
   earlier slot, or in step 1 of this boundary, has completed, and a swap
   whose beat falls in any clock of this slot, clock 0 included, completes
   its job after the release. A job released while the previous job of the
   same path has not completed is dropped, a deadline miss is counted and
   the slot stays idle for that path.
3. Each pending job gets the slack ``d - t - 2``. A job with negative slack
   is dropped and counted as a deadline miss. ``MIN_SLACK`` keeps the
   smallest slack seen for the path (reset value 127, signed 8 bits).
4. At most one job is dispatched per slot. When one or more jobs were
   released in step 2 of this boundary, the one of them with the earliest
   ``d`` is dispatched, the lowest path number on a tie. When no job was
   released at this boundary, the pending job with the earliest ``d`` is
   dispatched, the lowest path number on a tie. A release that is dropped
   in step 2 or 3 still counts as a release at this boundary, so the slots
   open to an older pending job depend only on the periods, phases, modes
   and quarantine of the paths. A pending job is therefore never dispatched
   in a slot in which another path released a job.

A dispatched job captures, aligns and accumulates in its dispatch slot, and
solves, converts and loads in the next slot, in parallel with the next
job's capture. The engine arms a swap in step 1 above: the swap of a
loaded set at the end of its solve slot, and a swap back to the last good
bank at the end of the slot in which it was decided. The one exception is
the swap back of a job that section 6.2 ends in clock 7, which is armed in
that clock. The arming clock is therefore known from the slot count alone.
A job completes when the swap that it armed takes effect, or when it ends
without a swap: in step 1 at the end of its last slot, or in clock 7 for a
job ended there. A completion in a slot later than ``d`` counts a deadline
miss. ``COMPLETE_COUNT`` counts completions.

The outcome for a path whose previous job is still completing at a release
is given in the table below for each order of events, with the previous job
dispatched in slot ``t0``.

+-------------------------------------------------+-----------------------------------------+
| State of the previous job at the release        | Outcome of the released job             |
+=================================================+=========================================+
| Ended in its dispatch slot without a swap       | Completed in step 1 of ``t0 + 1``, so a |
| (fault, no signal, MONITOR)                     | release at ``t0 + 1`` is pending        |
+-------------------------------------------------+-----------------------------------------+
| In its solve slot (release at ``t0 + 1``)       | Dropped, one miss                       |
+-------------------------------------------------+-----------------------------------------+
| Capture checks in flight, job ending in clock 7 | Dropped, one miss                       |
| of ``t0 + 1`` (release at ``t0 + 1``)           |                                         |
+-------------------------------------------------+-----------------------------------------+
| Ended in clock 7 of ``t0 + 1`` without a swap   | Completed in ``t0 + 1``, so a release   |
|                                                 | at ``t0 + 2`` is pending                |
+-------------------------------------------------+-----------------------------------------+
| Ended in its solve slot without a swap          | Completed in step 1 of ``t0 + 2``, so a |
| (solver or conversion fault)                    | release at ``t0 + 2`` is pending        |
+-------------------------------------------------+-----------------------------------------+
| Swap armed in step 1 of this boundary           | Dropped, one miss, even when the swap   |
|                                                 | takes effect in the same slot           |
+-------------------------------------------------+-----------------------------------------+
| Swap armed at an earlier boundary or in clock 7 | Dropped, one miss                       |
| of the previous slot, not yet taken             |                                         |
+-------------------------------------------------+-----------------------------------------+
| Swap taken in an earlier slot                   | Pending                                 |
+-------------------------------------------------+-----------------------------------------+

When every slot has at most one release, which holds for the default
periods and phases, each job is dispatched in its release slot or dropped there,
so a path's capture instants, and hence its outputs, depend only on its own
jobs. A faulted or late path then delays no other path. When two paths
release in one slot, the later deadline waits for a slot in which no job is
released, so a path can be delayed by at most one capture slot for each
job released with it, and a job that cannot be dispatched within its slack
is dropped with a counted miss. With the default period of 4 slots the
refresh interval of a path is 4 slots plus the wait of its swap for the
boundary beat, so the boundary period of a path in ADAPT must be at most
17,280 beats at the default slot length.

6.2 Capture
-----------

The engine status registers and counters (``JOB_STATUS``, ``LAST_NMSE``,
``CAPTURE_INDEX``, ``ENG_STATUS``, ``MIN_SLACK``, ``GAIN_REF`` and the
counters) change in the slot in which the work that sets them ends, at any
clock of it, and hold their final value from the next slot boundary on.

The clocks of a slot are numbered from 0 at its first clock. The boundary
steps of section 6.1 take clocks 0 to 4: step 1 in clock 0, the mode change
of section 6.8 in clock 1, and steps 2, 3 and 4 in clocks 2, 3 and 4. A
swap is armed on a path from the clock after the request reaches the path
up to and including the clock of the boundary beat that takes it, so the
swap beat itself is never captured. A ``SWAP_REQ`` write performed in
clock ``w`` reaches the path in clock ``w`` unless it is held. The capture
of a job of path ``p`` dispatched in slot ``t`` follows the clocks in the
table below.

+---------------------------------------+---------------------------------------------+
| Event                                 | Clock                                       |
+=======================================+=============================================+
| Capture start. ``ENG_SETTLE``,        | Clock 5 of slot ``t``                       |
| ``ENG_OBS_OFFSET``, the segment       |                                             |
| limits and ``GAIN_REF`` are taken for |                                             |
| the job                               |                                             |
+---------------------------------------+---------------------------------------------+
| ``obs_path_sel`` becomes ``p``        | Clock 6 of slot ``t``                       |
+---------------------------------------+---------------------------------------------+
| Observed beats discarded for settling | The first ``ENG_SETTLE`` valid observed     |
|                                       | beats in clock 6 of slot ``t`` or later     |
+---------------------------------------+---------------------------------------------+
| First transmit clock ``a``            | The first clock, not before clock 6 of slot |
|                                       | ``t`` and later than the last discarded     |
|                                       | beat, in which ``p`` advances with no swap  |
|                                       | armed on ``p``                              |
+---------------------------------------+---------------------------------------------+
| ``SWAP_REQ`` of ``p`` performed in    | Not held by this capture. The swap is armed |
| clock ``w`` of slot ``t``, ``w <= 5`` | from the clock after it reaches the path,   |
|                                       | and the capture waits for its swap beat     |
+---------------------------------------+---------------------------------------------+
| ``SWAP_REQ`` of ``p`` performed from  | Held                                        |
| clock 6 of slot ``t`` up to the clock |                                             |
| before the handover                   |                                             |
+---------------------------------------+---------------------------------------------+
| Handover of a held request when the   | ``e + 7``, or clock 2 of slot ``t + 1`` if  |
| capture ends or is aborted            | that is earlier or the capture has not      |
|                                       | ended (the abort at the boundary)           |
+---------------------------------------+---------------------------------------------+
| Handover of a held request at an      | The second clock of the reset               |
| engine reset                          |                                             |
+---------------------------------------+---------------------------------------------+

``e`` is the clock that ends the capture: the clock of its last observed
beat, or the clock of the beat or segment end whose check ends it with a
fault or outcome. A held request is handed to the path in the handover
clock and then acts as a ``SWAP_REQ`` performed in that clock. A request
performed in the handover clock itself reaches the path directly and makes
one swap with the held one. A second request while one is held is accepted
and merges with it into one swap. ``CAPTURE_INDEX`` reports the sample
index of the beat at the actuator input of ``p`` in clock ``a``. A job that
converts a starting vector does not capture, holds no request and leaves
``obs_path_sel`` unchanged.

The transmit window is the 2,048 beats at the actuator input of ``p`` on
2,048 consecutive clocks, starting with the first. Every one of these
clocks must be an advance of ``p`` with a real beat, otherwise the job ends
with a capture-gap fault. The observed window is the 2,048 clocks starting
``ENG_OBS_OFFSET`` clocks after the first transmit clock. Each of them must
carry a valid observed beat, otherwise the job ends with a feedback-loss
fault. Beat ``k`` of a window gives samples ``2k`` and ``2k+1``, called
``u(n)`` for the transmit window and ``y(n)`` for the observed window.

Each window is checked in 8 segments of 512 samples as it is captured. With
``Pu`` and ``Py`` the sums of ``I^2 + Q^2`` over a segment:

* a transmit segment with ``(Pu >> 25) < ENG_TX_POWER_MIN`` ends the job with
  the no-signal outcome, which is not a fault;
* an observed segment with ``(Py >> 25) < ENG_OBS_POWER_MIN`` is a
  feedback-loss fault;
* an observed segment with more than ``ENG_SAT_LIMIT`` samples that have a
  component at -32768 or 32767 is a saturation fault.

A check acts at the end of its segment. The job ends at the first fault or
outcome in time. Outcomes in one clock rank in this order: capture gap,
no signal, feedback loss, saturation.

The checks of the beat in clock ``e`` report in clock ``e + 7``. The clock
in which the result of a capture acts near the end of its dispatch slot is
given in the table below, with ``L`` the ``ENG_SLOT_LEN`` of slot ``t``,
whose last clock is ``L - 1``.

+---------------------------------------------+--------------------------------------------+
| Capture at the end of slot ``t``            | Clock in which its result acts             |
+=============================================+============================================+
| Ended with ``e <= L - 7``                   | ``e + 7``, which is step 1 of slot         |
|                                             | ``t + 1`` when ``e = L - 7``               |
+---------------------------------------------+--------------------------------------------+
| Ended with ``e >= L - 6``, or not ended by  | Clock 7 of slot ``t + 1``, in which the    |
| clock ``L - 1``                             | job ends                                   |
+---------------------------------------------+--------------------------------------------+

A job of the second row is not ended in step 1. Its capture takes no beat
from clock 0 of slot ``t + 1`` on, and the checks of the beats up to clock
``L - 1`` complete. The job ends in clock 7 with the first fault or no-signal
outcome in time among them, or with the overrun fault when none of them
fired. A capture whose last observed beat falls in the last six clocks of
the slot therefore ends as an overrun. ``JOB_STATUS``, ``FAULT_COUNT``, the
consecutive-fault count, ``JOB_FAULT`` and the quarantine follow this
outcome as for a job ended inside its slot. ``CAPTURE_INDEX`` is set in
clock 7 when a check fired, and is left unchanged when the job ends as an
overrun.

When the outcome is a capture-gap, feedback-loss or saturation fault that
arms the swap back of section 6.6, the engine's request reaches the path in
clock 7. The swap is armed from clock 8 and takes the first boundary beat
after it, and the job completes when it takes effect. A job that arms no
swap completes in clock 7. Section 6.6 gives when an overrun arms a swap
back. Up to clock 7 the job counts as a job in capture of its path,
so a release of the path at this boundary is dropped with one miss (section
6.1) and a mode change waits for the next boundary (section 6.8).

A path held in reset (section 3.1) does not advance, so its capture follows
the rules above in this way:

* a reset that begins before the first transmit clock delays that clock
  until the reset has ended. A capture that finds no first transmit clock,
  or cannot end in its slot, ends with the overrun fault of section 6.7;
* a reset that begins inside the transmit window ends the job with a
  capture-gap fault, with ``e`` at the latest in the first clock of the
  reset;
* a reset that begins after the transmit window leaves the capture as it
  is, and its observed window is checked as usual.

6.3 Alignment
-------------

Lag. For ``L = 0 .. 64``, ``c(L) = sum over n = 0..1023 of u(n) *
conj(y(n + L))`` and ``cm(L) = (c(L).re >>> 16)^2 + (c(L).im >>> 16)^2``.
``Lp`` is the ``L`` with the largest ``cm``, the lowest on a tie. With ``Eu``
the sum of ``|u(n)|^2`` and ``Ey`` the sum of ``|y(n + 32)|^2``, both over
``n = 0..1023`` and shifted right by 16, the job ends with an alignment
fault when ``Lp < 4``, ``Lp > 60`` or ``cm(Lp) * 2^32 < ENG_CORR_MIN^2 * Eu *
Ey``.

Fractional delay. With ``a = cm(Lp-1)``, ``m = cm(Lp)``, ``b = cm(Lp+1)`` and
``den = 2*(2m - a - b)``, ``q = floor((64*|b - a| + den) / (2*den))`` by
the sequential divider and ``f32 = sign(b - a) * min(q, 16)`` (0 when
``den = 0``). The delay in 1/32 sample is ``dl = 32*Lp + f32``, split into
``Li = dl >> 5`` and ``f = dl & 31``.

Held delay. The loop delay of a path is fixed by its hardware, so each
path holds a delay ``DH`` in 1/32 sample with a flag ``HELD``. ``rst_n``
and an engine reset set both to 0. A change of the path's effective mode
and a write of 1 to ``QUARANTINE_CLEAR`` clear ``HELD`` and keep ``DH``.
In every capture that passes the lag and correlation checks above, MONITOR
and ADAPT alike:

* without ``HELD``, the estimate ``dl`` is taken as ``DH`` and ``HELD`` is
  set (acquisition);
* with ``HELD`` and ``|Lp - ((DH + 16) >> 5)| <= 1``, the capture uses
  ``dl = DH``, and the estimate of this capture is discarded;
* with ``HELD`` and the peak outside that window of one sample on either
  side of the held lag, the estimate ``dl`` is taken as the new ``DH``
  (re-acquisition).

``ENG_DELAY`` reads ``DH`` and ``HELD`` of each path. A capture reads
``HELD`` and ``DH`` of its path in its decision clock, as ``ENG_DELAY``
shows them in that clock, and ``ENG_DELAY`` shows what it writes from the
next clock, its write clock (see Timing below). A clearing write performed
in clock ``w`` takes effect in clock ``w + 1``, and ``HELD`` reads 0 from
that clock. A clear that takes effect in or before the decision clock is
seen by the capture, which then acquires. A clear that takes effect in the
write clock acts after the capture's write, so ``DH`` takes the value of
the capture and ``HELD`` ends 0, and the next capture acquires again. A
mode change cannot meet a capture of its own path, because section 6.8
changes the mode only at a boundary with no job of the path in capture.
``Li`` and ``f`` below come from the ``dl`` that the capture uses.

Filter. The aligned observation for ``n = 0 .. 3967`` is

``ya(n) = sat16((sum over k = 0..7 of FD[f][k] * y(n + Li - 3 + k) + 2^14) >>> 15)``

per component. ``FD[f][k] = round(32768 * h(f, k) / sum over k of h(f, k))``
with ``x = k - 3 - f/32`` and ``h = sinc(x) * (0.54 + 0.46*cos(pi*x/4))``.

Gain. With ``cg = sum over n = 0..3967 of u(n) * conj(ya(n))``, the vector
``(X, Y) = (cg.re >>> s, cg.im >>> s)`` is formed with the smallest ``s >=
0`` that makes both components lie in [-2^17, 2^17). The loop gain
``g = (gr, gi)`` at scale 2^15 is the CORDIC of section 4.1 applied to
``I = X``, ``Q = Y`` with ``X = I``, ``Y = Q`` (no factor 4) and ``U = (G *
39797 + 2^15) >> 16``, giving ``gr = U`` and ``gi = V``. ``G`` is the
``GAIN_REF`` that the job took at its capture start. The gain therefore
has the phase of ``cg`` and the magnitude ``G``, so a drift of the loop
gain shows in the error.

Gain latch. An ADAPT job that took a ``GAIN_REF`` of 0 uses ``G =
min(65535, floor(2^15 * Xm * 39797 * 2^s / (2^16 * Eya)))`` for its own
gain, where ``Xm`` is the final ``X`` of the CORDIC and ``Eya`` the sum of
``|ya(n)|^2``. It writes this ``G`` to ``GAIN_REF`` in its latch clock, the
clock in which its alignment ends without a fault, when ``GAIN_REF`` still
holds 0 in that clock and no ``GAIN_REF`` write is performed in that clock.
A write performed in the latch clock therefore wins, a write of a non-zero
value performed earlier prevents the latch, and a write performed later
overwrites the latched value. A job that is aborted before its latch clock,
or meets an engine reset in it, latches nothing.

Error and NMSE. For ``n = 0 .. 3967``,

``e(n) = ((cmul(g, ya(n)) + 2^14) >>> 15) - u(n)``

per component, and ``Ee``, ``Eu2`` are the sums of ``|e(n)|^2`` and
``|u(n)|^2``. ``LOG(x)`` of a positive integer is ``256*k + LT[j]`` with
``k = bitlen(x) - 1``, ``j`` the six bits below the leading one (zeros
appended when ``k < 6``) and ``LT[j] = round(256*log2(1 + j/64))``. The NMSE
is ``LAST_NMSE = ((LOG(Ee) - LOG(Eu2)) * 771) >>> 8`` in dB at scale 2^-8
(``Ee = 0`` counts as ``LOG = 0``).

Timing. The alignment and the accumulation take a fixed number of clocks,
whatever the data, the outcome and the reads of the engine windows. The
clocks of a job are given in the table below relative to the capture end
``e`` of section 6.2, with ``N`` the ``ENG_NUM_BASIS`` of the job.

+----------------------------------------------------+----------------------+
| Event                                              | Clock                |
+====================================================+======================+
| Alignment start                                    | ``e + 8``            |
+----------------------------------------------------+----------------------+
| Held-delay decision clock, ``HELD`` and ``DH`` of  | ``e + 5,453``        |
| the path read                                      |                      |
+----------------------------------------------------+----------------------+
| Held-delay write clock, first clock in which       | ``e + 5,454``        |
| ``ENG_DELAY`` shows the values of the capture      |                      |
+----------------------------------------------------+----------------------+
| Alignment end, with or without an alignment fault, | ``e + 13,628``       |
| and gain latch clock                               |                      |
+----------------------------------------------------+----------------------+
| Accumulation start                                 | ``e + 13,630``       |
+----------------------------------------------------+----------------------+
| Accumulation end                                   | ``e + 13,628 + C(N)``|
+----------------------------------------------------+----------------------+

A job that does not solve ends the work of its dispatch slot at the
alignment end, which is the case for an alignment fault, for MONITOR and
for a candidate that the health monitor of section 6.6 rolls back. A job
that solves ends it at the accumulation end. ``C(N)``, the clocks from the alignment end to
the accumulation end, is given in the table below. It follows from the
passes of 16 entries over the window and from the fit target, which takes
``N`` rounded up to an even number, at least 2, clocks per sample. The
entries are taken in passes of 16, the ``A`` entries of section 6.4 row by row and then
the ``B`` entries. A pass of ``A`` entries alone runs while the fit target
is formed, and a pass that holds a ``B`` entry waits for the whole target,
so ``C(N)`` can fall from one ``N`` to the next (``N`` = 6, 8 and 20).

+-------+-----------+-------+-----------+-------+-----------+
| N     | C(N)      | N     | C(N)      | N     | C(N)      |
+=======+===========+=======+===========+=======+===========+
| 0     | 4,022     | 11    | 51,654    | 22    | 99,362    |
+-------+-----------+-------+-----------+-------+-----------+
| 1     | 11,962    | 12    | 55,668    | 23    | 103,286   |
+-------+-----------+-------+-----------+-------+-----------+
| 2     | 11,962    | 13    | 63,600    | 24    | 107,298   |
+-------+-----------+-------+-----------+-------+-----------+
| 3     | 19,902    | 14    | 63,598    | 25    | 111,228   |
+-------+-----------+-------+-----------+-------+-----------+
| 4     | 19,912    | 15    | 71,534    | 26    | 115,238   |
+-------+-----------+-------+-----------+-------+-----------+
| 5     | 31,854    | 16    | 71,536    | 27    | 123,170   |
+-------+-----------+-------+-----------+-------+-----------+
| 6     | 27,842    | 17    | 79,476    | 28    | 123,170   |
+-------+-----------+-------+-----------+-------+-----------+
| 7     | 39,790    | 18    | 79,482    | 29    | 127,104   |
+-------+-----------+-------+-----------+-------+-----------+
| 8     | 35,780    | 19    | 91,426    | 30    | 127,102   |
+-------+-----------+-------+-----------+-------+-----------+
| 9     | 47,726    | 20    | 87,406    | 31    | 135,038   |
+-------+-----------+-------+-----------+-------+-----------+
| 10    | 47,726    | 21    | 95,352    | 32    | 140,720   |
+-------+-----------+-------+-----------+-------+-----------+

6.4 Normal equations
--------------------

The basis table holds ``ENG_NUM_BASIS`` entries ``j``, each with a term
``t_j`` and a power ``p_j``. Term ``t`` has the signal delay ``m_t`` and the
envelope delay ``l_t`` of ``ENG_TERM_CFG[t]``. With ``idx`` the magnitude
index of section 4.4 computed on ``u`` and ``R[i][p] = round(32768 * ((i +
0.5)/64)^p)``, for ``n = 3 .. 3967``:

``phi_j(n) = (u(n - m_j) * R[idx(n - l_j)][p_j] + 2^14) >>> 15``

``phiF_j(n)`` is the same with ``min(idx(n - l_j), H)``, where ``H`` is the
fill bin (``Hf`` below) of the set that was applied during the capture.

The target of the fit is ``z(n) = sat19(xa(n) - ((mu * e(n) + 2^14) >>> 15))``,
where ``sat19`` clamps each component to [-262144, 262143], with
``mu = ENG_MU`` and ``xa(n) = (sum over j of cmul(c_j, phiF_j(n)) + 2^15) >>>
16``, where ``c`` is the coefficient vector of the applied set. ``xa`` is the
output of the applied set as loaded, filled bins included, so a set filled
above its fill bin never leaves the stored vector and the loaded tables
disagreeing.

The accumulator forms ``A[i][j] = sum over n of conj(phi_i(n)) *
phi_j(n)`` for ``i <= j`` and ``B[i] = sum over n of conj(phi_i(n)) *
z(n)``. Each entry is stored in block floating point as two 32-bit
mantissas and an exponent ``s``: the smallest ``s >= 0`` for which both
``re >>> s`` and ``im >>> s`` lie in [-2^31, 2^31). Entry ``k`` of the
window runs through ``A`` row by row (``i = 0..N-1``, ``j = i..N-1``) and
then ``B``. ``Hr``, the largest ``idx(n)`` over ``n = 0 .. 3967``, is the
highest bin reached, and ``Hf = min(63, Hr + (Hr >> 2))`` is the fill bin of
the set solved from the capture. A capture of 4,096 samples reaches lower
peaks than the traffic that follows it, and the fitted polynomial holds
a quarter beyond ``Hr`` far better than a constant does.

6.5 Solver
----------

The solver of a job reads the normal equations of its capture and the
path's last good vector. The solver works on the exact entries ``A = m * 2^s``. In this section
``v >> k`` with a negative ``k`` means ``v << -k``. For each ``i``, ``e_i`` is
the smallest integer (possibly negative) for which ``A[i][i] >> (2*e_i) <
2^30``; a zero diagonal is a solver fault. With ``eb`` the smallest integer ``>= 0``
for which every ``|B[i] >> e_i| >> eb < 2^30``, where the bound applies to
each component of the complex value:

* ``At[i][j] = A[i][j] >> (e_i + e_j)`` per component (arithmetic shift),
  and ``At[i][i] += ENG_LAMBDA << 14``;
* ``Bt[i] = ((B[i] >> e_i) >> eb) + ((ENG_LAMBDA * c_i) >> (eb + 2 - e_i))``
  per component, where ``c`` is the vector of the applied set of section 6.4
  at scale 2^16.

The second term of ``Bt`` centres the regularization on the applied vector,
so ``ENG_LAMBDA`` damps the change of the coefficients from one refresh to
the next and does not pull them towards zero.

Cholesky, column by column for ``j = 0 .. N-1``, all values at scale 2^30.
Every real product in this section is shifted right by 30 (arithmetic) on
its own as it is formed, before it is added to or subtracted from anything,
so a complex product is ``((a.re*b.re) >>> 30) - ((a.im*b.im) >>> 30)`` and
``((a.re*b.im) >>> 30) + ((a.im*b.re) >>> 30)``, with the conjugate taken by
negating the shifted term:

* ``dj = At[j][j] - sum over k < j of |L[j][k]|^2``; ``dj <= 0`` is a solver
  fault;
* ``L[j][j] = isqrt(dj << 30)`` and ``inv_j = floor(2^60 / L[j][j])`` by the
  sequential divider;
* for ``i > j``: ``L[i][j] = ((conj(At[j][i]) - sum over k < j of L[i][k] *
  conj(L[j][k])) * inv_j) >>> 30``.

Substitution: ``w_i = ((Bt[i] - sum over k < i of L[i][k] * w_k) * inv_i)
>>> 30`` for ``i = 0 .. N-1``, then ``x_i = ((w_i - sum over k > i of
conj(L[k][i]) * x_k) * inv_i) >>> 30`` for ``i = N-1 .. 0``. A ``|w_i|``
or ``|x_i|`` of 2^38 or more in either component is a solver fault. With
``r = eb - e_i - 14`` the new vector at scale 2^16 is ``cn_i = x_i << r``
when ``r >= 0`` and ``cn_i = (x_i + 2^(-r-1)) >>> -r`` otherwise. A ``cn_i`` outside the signed 24-bit
range is a solver fault.

Conversion. For every term ``t`` and bin ``i = 0 .. 63``,

``LUT_t[i] = (sum over j with t_j = t of cmul(cn_j, R[min(i, Hf)][p_j]) +
2^14) >>> 15``

An entry with a component outside [-131072, 131071] in a bin ``i <= Hf`` is
a conversion fault and nothing is loaded. Otherwise the 512 entries and the
term configurations (``ENG_TERM_CFG`` with the enable of each term that has
a basis entry) are written to the inactive bank of ``p``, and the swap is
armed. The starting vector is converted the same way with ``Hf = 63``.

6.6 Health monitor
------------------

Each path keeps a last good vector ``cg`` with its bank and fill bin, a
candidate vector ``cc``, and the reference NMSE. In ADAPT a capture judges
the set applied during it:

* With the last good set applied, the NMSE becomes the reference and a new
  candidate is solved. The first capture after the starting vector is such
  a capture.
* With a candidate applied, the candidate diverged when its NMSE exceeds
  the reference by more than ``ENG_NMSE_MARGIN`` or exceeds
  ``ENG_NMSE_CEILING``. Then the swap back to the last good bank is armed,
  nothing is solved, and the outcome is rolled back, which counts as a
  fault. Otherwise the candidate becomes the last good set with its NMSE
  as the reference, and a new candidate is solved.

The judgement is made at the alignment end. A candidate accepted there stays
the last good set when the accumulation of the same job then overruns, and
only the new candidate is lost.

A capture-gap, feedback-loss, saturation or alignment fault while a
candidate is applied also arms the swap back to the last good bank. An
overrun arms the swap back only when it quarantines the path with a
candidate applied, at the end of slot ``t + 1``, where ``t`` is the
dispatch slot of the job. Every fault increments ``FAULT_COUNT`` and the
consecutive-fault count, which a committed or no-signal job clears. At ``ENG_FAULT_LIMIT`` consecutive faults
the path is quarantined with its last good set applied and gets no jobs
until ``QUARANTINE_CLEAR``, which also clears the consecutive-fault count.
MONITOR jobs capture, align and check, report
the NMSE and never solve. The engine arms a swap back only while the path
is in ADAPT, because software owns the bank in the other modes, so a fault
or a quarantine of a MONITOR path leaves an applied candidate in place.
Nothing the engine does for one path writes any
state of another path.

6.7 Outcomes
------------

The outcome of each job is written to ``JOB_STATUS`` with the codes of
section 5.6. The alignment and accumulation of a job must end by the last
clock of its dispatch slot, clock ``L - 1`` with ``L`` the ``ENG_SLOT_LEN``
of that slot, and the solve, conversion and load by the last clock of the
next slot. Such work that is still running at the boundary is aborted with
the overrun fault in step 1. A capture whose checks are in flight at the
end of the slot ends its job as section 6.2 gives.

With the timing of section 6.3, a capture that ends in clock ``e`` of its
dispatch slot gets its alignment outcome when ``e <= L - 13,629``, and a job
that solves also completes its accumulation when ``e <= L - 13,629 -
C(N)``. A later capture end makes the job an overrun. An alignment aborted
before its decision clock leaves ``DH`` and ``HELD`` unchanged, and one
aborted before its alignment end latches no gain.

A job with any fault raises ``JOB_FAULT``, quarantine raises
``QUARANTINE`` and each counted miss raises ``DEADLINE_MISS``.

6.8 Modes and ownership
-----------------------

A ``MODE`` write takes effect at the first slot boundary at which the path
has no job in capture or solve, no armed swap and no swap request held by a
capture. A job that section 6.2 ends in clock 7 counts as in capture at the
boundary before that clock. The change is made in clock 1 of the slot and
sees the path as step 1 of the boundary left it. A swap counts as armed
there when it was armed in step 1 or is armed in clock 0 or clock 1 in the sense of section
6.2, whether the engine or software armed it. This includes a swap whose
beat falls in clock 0 and a request that reaches the path in clock 0,
either written in that clock or handed over by a capture. A request held
by a capture counts up to and including the clock in which it is handed
over, so a MONITOR capture that holds a software request delays a change
to ADAPT until that swap has taken effect. A ``MODE`` write performed up to
and including clock 0 of a slot can take effect in clock 1 of that slot,
and a write performed in clock 1 waits for the next boundary. OFF runs no jobs. A job that is still pending when the
effective mode becomes OFF is discarded without a miss or a completion, and
``JOB_STATUS`` keeps its value.

In OFF and MONITOR software owns the inactive predistortion bank and the
coefficient store. In ADAPT the engine owns them, and software writes to
them and writes of 1 to ``SWAP_REQ`` are refused with SLVERR. Such a write
of the path performed in clock 1 of the slot in which its mode changes is
judged by the new mode. A change to ADAPT therefore refuses it, and a
change from ADAPT accepts it. With these rules the path never takes a set
on air that was armed by an owner other than the owner of its effective
mode.

The first ADAPT job, and each later one until such a load has ended without
a fault, converts and loads the starting vector in its solve slot instead
of capturing, so in its dispatch slot nothing is captured and
``obs_path_sel`` keeps its value. A software swap that is still armed at
that load holds the inactive bank, so the job ends with the overrun fault.

6.9 Recommended configuration
-----------------------------

The recommended configuration covers a PA with odd and even orders up to 7
and a memory of 3 samples. It is given in the table below. With its
periods and phases every slot has at most one release.

+-----------------------+----------------------------------------------------+
| Register              | Value                                              |
+=======================+====================================================+
| ``ENG_NUM_BASIS``     | 24, with the basis set below                       |
+-----------------------+----------------------------------------------------+
| ``ENG_MU``            | 0x8000                                             |
+-----------------------+----------------------------------------------------+
| ``ENG_LAMBDA``        | 64                                                 |
+-----------------------+----------------------------------------------------+
| ``JOB_PERIOD``        | 4 (the default)                                    |
+-----------------------+----------------------------------------------------+
| ``JOB_DEADLINE``      | 4 (the default)                                    |
+-----------------------+----------------------------------------------------+
| ``JOB_PHASE``         | ``p`` (the default)                                |
+-----------------------+----------------------------------------------------+
| ``ENG_SLOT_LEN``      | The default, or any length that covers the work of |
|                       | a dispatch slot in section 5.6 (about 123,400      |
|                       | clocks at 24 basis functions)                      |
+-----------------------+----------------------------------------------------+
| ``GAIN_REF``          | 0 (latched at the first ADAPT capture), or the     |
|                       | value for a PA in compression given below          |
+-----------------------+----------------------------------------------------+
| Coefficient store     | 65536 for entry 0, 0 for every other entry         |
+-----------------------+----------------------------------------------------+

The basis set is given in the table below. The entries of a term follow
each other with rising power, so ``ENG_BASIS[j] = t + 8*power``. Term 3
pairs the present sample with the envelope of the previous one, and its
power 0 is left out because it would repeat entry 0.

+------+---------------+---------------+---------------------+--------+----------+
| Term | ``SIG_DELAY`` | ``ENV_DELAY`` | ``ENG_TERM_CFG[t]`` | Powers | Entries  |
+======+===============+===============+=====================+========+==========+
| 0    | 0             | 0             | 0x00                | 0 to 6 | 0 to 6   |
+------+---------------+---------------+---------------------+--------+----------+
| 1    | 1             | 1             | 0x0A                | 0 to 4 | 7 to 11  |
+------+---------------+---------------+---------------------+--------+----------+
| 2    | 2             | 2             | 0x14                | 0 to 4 | 12 to 16 |
+------+---------------+---------------+---------------------+--------+----------+
| 3    | 0             | 1             | 0x08                | 1 to 4 | 17 to 20 |
+------+---------------+---------------+---------------------+--------+----------+
| 4    | 3             | 3             | 0x1E                | 0 to 2 | 21 to 23 |
+------+---------------+---------------+---------------------+--------+----------+

When all 32 basis functions are used, the set in the table below is
recommended, with the other registers as above. Term 5 pairs the previous
sample with the present envelope.

+------+---------------+---------------+---------------------+--------+----------+
| Term | ``SIG_DELAY`` | ``ENV_DELAY`` | ``ENG_TERM_CFG[t]`` | Powers | Entries  |
+======+===============+===============+=====================+========+==========+
| 0    | 0             | 0             | 0x00                | 0 to 7 | 0 to 7   |
+------+---------------+---------------+---------------------+--------+----------+
| 1    | 1             | 1             | 0x0A                | 0 to 6 | 8 to 14  |
+------+---------------+---------------+---------------------+--------+----------+
| 2    | 2             | 2             | 0x14                | 0 to 6 | 15 to 21 |
+------+---------------+---------------+---------------------+--------+----------+
| 3    | 0             | 1             | 0x08                | 1 to 4 | 22 to 25 |
+------+---------------+---------------+---------------------+--------+----------+
| 4    | 3             | 3             | 0x1E                | 0 to 2 | 26 to 28 |
+------+---------------+---------------+---------------------+--------+----------+
| 5    | 1             | 0             | 0x02                | 1 to 3 | 29 to 31 |
+------+---------------+---------------+---------------------+--------+----------+

PA in compression. When the peaks of the linearized output would come
close to the saturation of the PA, the latched gain leaves them no margin
and the loop cannot converge. ``GAIN_REF`` is then written before the
first ADAPT capture with 1.122 times the value that the latch would give
without predistortion, ``round(1.122 * 2^15 * |sum of u(n) * conj(y(n))| /
sum of |y(n)|^2)`` over the aligned observation, which sets the linear gain
of the loop 1 dB below the PA's average gain.

Refreshes. A refresh of a path is an ADAPT job with a capture after its
starting vector. The linearization targets of the requirements apply to
the set applied after the sixth refresh of each path. The double-precision
model of the algorithm has converged by then on the PA models of the
testbench.

7. Meeting requests
===================

Each case where two requests can meet on one register or resource is given
in the table below with its outcome.

+-----------------------------------------------+------------------------------------------+
| Case                                          | Outcome                                  |
+===============================================+==========================================+
| Counter clear and counter event in one clock  | The event is counted, the counter reads  |
|                                               | 1                                        |
+-----------------------------------------------+------------------------------------------+
| ``IRQ_STATUS`` clear and new event in one     | The flag stays set                       |
| clock                                         |                                          |
+-----------------------------------------------+------------------------------------------+
| ``SWAP_REQ`` write in the clock of a boundary | The boundary is not taken. The swap      |
| beat                                          | waits for the next boundary beat         |
+-----------------------------------------------+------------------------------------------+
| Write of 1 to ``SWAP_REQ`` while a swap is    | SLVERR, nothing changes                  |
| armed                                         |                                          |
+-----------------------------------------------+------------------------------------------+
| Inactive bank write while armed or draining   | SLVERR, nothing changes                  |
+-----------------------------------------------+------------------------------------------+
| Write of 1 to ``CFR_COMMIT`` while a commit   | SLVERR, nothing changes                  |
| is pending                                    |                                          |
+-----------------------------------------------+------------------------------------------+
| Shadow carrier or threshold write while a     | SLVERR, nothing changes                  |
| commit is pending                             |                                          |
+-----------------------------------------------+------------------------------------------+
| Write of 1 to ``CFR_COMMIT``, or shadow       | SLVERR, nothing changes                  |
| write, in the switch clock of a pending       |                                          |
| commit (section 4.2)                          |                                          |
+-----------------------------------------------+------------------------------------------+
| ``CFR_COMMIT`` or shadow write in the clock   | Accepted. A shadow write is used by the  |
| after the switch clock                        | next commit only                         |
+-----------------------------------------------+------------------------------------------+
| Write of 1 to ``CFR_COMMIT`` while the path   | Accepted and cancelled at once. The bank |
| is held in reset                              | it would build is null, ``SWITCH_INDEX`` |
|                                               | reads 512, the active bank stays         |
+-----------------------------------------------+------------------------------------------+
| Carrier disabled while its pulses are in      | Pulses in flight unchanged. Peaks from   |
| flight                                        | ``s_sw`` on use the new bank             |
+-----------------------------------------------+------------------------------------------+
| Path reset with a swap armed, or a swap armed | The swap stays armed and takes the first |
| during a path reset                           | boundary beat after the reset            |
+-----------------------------------------------+------------------------------------------+
| Write of 1 to ``PATH_CTRL.RESET`` performed   | The swap takes effect. The reset begins  |
| in the clock of a swap beat                   | in the next clock and clears the drain   |
|                                               | count                                    |
+-----------------------------------------------+------------------------------------------+
| Engine load into the inactive bank of a path  | The load completes and its swap takes    |
| held in reset, or a path reset that begins or | the first boundary beat after the reset. |
| ends during the load                          | The job completes at that beat, with a   |
|                                               | deadline miss when this is in a slot     |
|                                               | later than its deadline                  |
+-----------------------------------------------+------------------------------------------+
| Capture of a path held in reset               | Overrun when the capture finds no first  |
|                                               | transmit clock or cannot end in its      |
|                                               | slot. Capture-gap when the reset begins  |
|                                               | inside the transmit window               |
+-----------------------------------------------+------------------------------------------+
| Path reset with a commit pending              | The commit is cancelled, the bank being  |
|                                               | built is null, the active bank stays     |
+-----------------------------------------------+------------------------------------------+
| ``BOUNDARY_*`` write with a swap armed        | Accepted. The counter restarts and the   |
|                                               | swap takes the next boundary of the new  |
|                                               | rule                                     |
+-----------------------------------------------+------------------------------------------+
| ``BOUNDARY_*`` write in the clock of a        | The beat is judged by the old rule and   |
| boundary beat with a swap armed               | takes the swap. The counter restarts     |
|                                               | from the next advance                    |
+-----------------------------------------------+------------------------------------------+
| Engine swap request and capture start on one  | The swap is applied first, the capture   |
| path                                          | starts after it                          |
+-----------------------------------------------+------------------------------------------+
| Swap request during a capture                 | Waits for the end of the capture         |
+-----------------------------------------------+------------------------------------------+
| ``MODE`` write while a job or armed swap of   | Takes effect at the first slot boundary  |
| the path is in progress                       | after both have ended                    |
+-----------------------------------------------+------------------------------------------+
| ``SWAP_REQ`` reaching the path in clock 0 of  | The swap counts as armed. The change     |
| the boundary of a pending ``MODE`` change     | waits for the first boundary after its   |
|                                               | beat                                     |
+-----------------------------------------------+------------------------------------------+
| Software request held by a capture at the     | The change waits for the first boundary  |
| boundary of a pending ``MODE`` change         | after the handed-over swap has taken     |
|                                               | effect                                   |
+-----------------------------------------------+------------------------------------------+
| Capture checks in flight at the end of the    | The job ends in clock 7 of the next slot |
| dispatch slot                                 | with the first fault or no-signal        |
|                                               | outcome of those checks, or as an        |
|                                               | overrun. A release of the path at that   |
|                                               | boundary is dropped with one miss and a  |
|                                               | ``MODE`` change waits for the next       |
|                                               | boundary                                 |
+-----------------------------------------------+------------------------------------------+
| Write of 1 to ``SWAP_REQ``, inactive bank or  | Judged by the new mode. A change to      |
| coefficient store write in clock 1 of a       | ADAPT refuses it with SLVERR, a change   |
| ``MODE`` change                               | from ADAPT accepts it                    |
+-----------------------------------------------+------------------------------------------+
| Last good window read while the health        | Each word is of the old or the new       |
| monitor updates the vector                    | vector. Section 5.7 gives the read of a  |
|                                               | whole vector                             |
+-----------------------------------------------+------------------------------------------+
| Coefficient store write in ADAPT              | SLVERR, nothing changes                  |
+-----------------------------------------------+------------------------------------------+
| Engine configuration write during a job       | Accepted. The job keeps the values that  |
|                                               | it took in clock 5 of its dispatch slot  |
|                                               | to its end, its solve slot included. The |
|                                               | next job to take them gets the new value |
+-----------------------------------------------+------------------------------------------+
| ``ENG_SLOT_LEN`` write in the last clock of   | The write of the last clock sets the     |
| slot ``t`` or in clock 0 of slot ``t + 1``    | length of slot ``t + 1``, the write of   |
|                                               | clock 0 that of slot ``t + 2``           |
+-----------------------------------------------+------------------------------------------+
| ``JOB_PERIOD`` or ``JOB_PHASE`` write in      | A write in clock 2 counts for the        |
| clock 2 or 3 of slot ``t``                    | release at the boundary of slot          |
|                                               | ``t + 1``, a write in clock 3 from the   |
|                                               | boundary of slot ``t + 2`` on            |
+-----------------------------------------------+------------------------------------------+
| ``JOB_DEADLINE`` write in clock 1 or 2 of a   | A write in clock 1 sets the deadline of  |
| slot in which the path releases a job         | that job, a write in clock 2 only those  |
|                                               | of later releases. A released job keeps  |
|                                               | its deadline                             |
+-----------------------------------------------+------------------------------------------+
| Last good window after the path leaves ADAPT  | Unchanged through OFF, MONITOR and an    |
|                                               | engine reset, until a load of the        |
|                                               | starting vector in ADAPT ends without a  |
|                                               | fault                                    |
+-----------------------------------------------+------------------------------------------+
| Coefficient store write in OFF or MONITOR     | Accepted. It changes the starting vector |
|                                               | and never the last good window           |
+-----------------------------------------------+------------------------------------------+
| Normal equation window read while a job       | Each re or im word is of the previous or |
| accumulates                                   | of the new capture. The exp word of an   |
|                                               | entry that is being written can join the |
|                                               | halves of both. An overrun leaves        |
|                                               | entries of both captures                 |
+-----------------------------------------------+------------------------------------------+
| Last solve window read while the engine       | Each word is of the old or the new       |
| stores a solved vector or a converted         | vector, so the words of one vector can   |
| starting vector                               | come from both                           |
+-----------------------------------------------+------------------------------------------+
| Coefficient store write of a path while the   | Cannot occur. The engine reads the       |
| engine reads its starting vector              | starting vector only for an ADAPT job of |
|                                               | the path, whose writes are refused from  |
|                                               | clock 1 of the change to ADAPT           |
+-----------------------------------------------+------------------------------------------+
| ``GAIN_REF`` write around the capture start   | A write performed up to and including    |
|                                               | clock 4 of the dispatch slot is taken by |
|                                               | the job, a later one is not              |
+-----------------------------------------------+------------------------------------------+
| ``GAIN_REF`` write and the gain latch of a    | A write performed in the latch clock     |
| job that took 0, latch clock ``e + 13,628``   | wins and nothing is latched. An earlier  |
|                                               | write of a non-zero value prevents the   |
|                                               | latch, an earlier write of 0 does not. A |
|                                               | later write overwrites the latched value |
+-----------------------------------------------+------------------------------------------+
| ``QUARANTINE_CLEAR`` and the held-delay       | A clear performed up to and including    |
| decision of a capture of the path, decision   | clock ``e + 5,452`` makes the capture    |
| clock ``e + 5,453``                           | acquire, so ``HELD`` ends 1. A clear     |
|                                               | performed in clock ``e + 5,453`` acts    |
|                                               | after the capture's write: ``DH`` takes  |
|                                               | the capture's value and ``HELD`` ends 0. |
|                                               | A later clear clears ``HELD`` alone      |
+-----------------------------------------------+------------------------------------------+
| Mode change and the held-delay decision of a  | Cannot meet. The mode changes only at a  |
| capture of the path                           | boundary with no job of the path in      |
|                                               | capture                                  |
+-----------------------------------------------+------------------------------------------+
| ``QUARANTINE_CLEAR`` and a fault that reaches | A clear takes effect in the clock after  |
| ``ENG_FAULT_LIMIT`` on the path               | it is performed. One that takes effect   |
|                                               | in the clock of the fault acts after the |
|                                               | fault. The fault is counted and          |
|                                               | quarantines the path, raising            |
|                                               | ``QUARANTINE``, and the clear then lifts |
|                                               | the quarantine and clears the            |
|                                               | consecutive-fault count, so the path     |
|                                               | gets its next job                        |
+-----------------------------------------------+------------------------------------------+
| AXI4-Lite read and write in progress together | Order free. A read sampled in the clock  |
|                                               | of the write returns the old value       |
+-----------------------------------------------+------------------------------------------+

8. Implementation status
========================

Every unit of this specification is implemented. The results of the
current release, its failing tests and its missed targets are listed in
the known issues of the release.
