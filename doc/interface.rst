Gorontalo-DPD interface specification
=====================================

Gorontalo-DPD linearizes the transmit path of a 64T64R radio. Each of the
``NUM_CHAINS`` chains passes through two-stage peak-cancellation crest factor
reduction (CFR), a hard clipper and a LUT predistorter built on a generalized
memory polynomial with neighbor-crosstalk terms. One observation receiver per
observation input is switched across the chains, and the captured PA output
drives a least-squares solver whose result is evaluated into LUTs and swapped
in at a slot boundary.

This document states what is seen at the ports and registers. It is the
reference for the reference models and the tests. Where the RTL and this
document disagree, this document decides.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - Parameter
     - Values
     - Meaning
   * - ``NUM_CHAINS``
     - 64 shipped, 4 and 8 for tests, proofs and layout
     - transmit chains
   * - ``NUM_OBS``
     - 1 or 2
     - observation inputs; with 2, input 0 serves chains 0 to N/2-1 and
       input 1 serves chains N/2 to N-1

Both variants are the same module ``gd_top``. The file list
``rtl/gd_top_obs1.f`` builds ``NUM_OBS = 1`` and ``rtl/gd_top_obs2.f`` builds
``NUM_OBS = 2``. The defaults come from the macros ``GD_NUM_CHAINS`` and
``GD_NUM_OBS``.

Clock and reset
---------------

Everything runs on ``clk`` at 368.64 MHz. ``rst_n`` is the only reset. It is
synchronous and active low, and every port belongs to this one domain.

``rst_n`` is also the reset of the AXI interface, and the subordinate and the
interconnect must be reset with it. After a reset the DMA takes write
responses and read data at once, every AXI ID is zero and its counts of
outstanding bursts start at zero, so a response to a burst issued before the
reset would be taken as part of a new command. A write command could then
never end, or old read data could be written into a new image.

``rst_n`` reaches the registers through a reset tree of two register stages
(``GD_RESET_DELAY``), so every register sees it two rising edges late, on
assertion and on release alike. Every register enters and leaves reset at the
same edge, and a reset of one cycle is applied in full. Cycles are counted by
the rising edge that ends them. Cycle 0 is the first cycle in which ``rst_n``
is low, and cycle R is the first cycle after it in which ``rst_n`` is high.

.. list-table:: Reset timing
   :header-rows: 1

   * - Cycles
     - Registers
     - Handshake outputs
     - Other outputs
   * - 0 to 2
     - run on as without reset, and take their reset values at the edge
       that ends cycle 2
     - low
     - as without reset
   * - 3 to R+2
     - hold their reset values, and take the inputs of cycle R+2 at the edge
       that ends it
     - low
     - reset values
   * - from R+3
     - run
     - as the logic drives them
     - as the logic drives them

The handshake outputs are ``s_apb_pready``, every AXI valid and ready output
and ``m_tx_valid``. ``rst_n`` forces them low itself, without waiting for a
clock edge, so no transfer is offered or accepted in any cycle in which
``rst_n`` is low, the first included, and they stay low until the registers
have left reset. No transfer takes place at any port in cycles 0 to R+2. The
logic still takes the other inputs of cycles 0 and 1, and the reset clears
their effect. The other outputs are driven from flops. In cycles 0 to 2
they carry on as without reset, so ``m_tx_data`` still carries the output of
the transmit path while ``m_tx_valid`` is low. From cycle 3 ``m_tx_data`` is
zero, ``m_obs_en`` and ``irq`` are low, and the other outputs hold their reset
values.

In cycle R+2 every register holds its reset value, no commit is pending, and
every chain is in DPD bypass with CFR bypassed. The edge that ends it is the
first at which the registers take their inputs:

* The first ``s_tx`` sample taken is the sample of cycle R+2. The transmit
  path behaves as if every earlier sample had been zero.
* The register file starts an access in cycle R+2 at the earliest. An access
  whose setup phase falls in cycle R or R+1 waits with ``PREADY`` low and
  starts in cycle R+2, so an access to a global register set up in cycle R
  completes in cycle R+3.
* The first AXI transfer can take place in cycle R+3.
* ``slot_strobe`` and ``s_temp_valid`` are first taken in cycle R+2.

Ports
-----

Vectors over chains are flattened. Chain ``c`` occupies bits
``[32*c+31:32*c]`` of a sample bus, with I in the low half and Q in the high
half, both signed two's complement with full scale at 1.0 (Q1.15).

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - ``clk``
     - in
     - 1
     - sample clock, 368.64 MHz
   * - ``rst_n``
     - in
     - 1
     - synchronous reset, active low
   * - ``s_tx_valid``
     - in
     - 1
     - input samples valid, common to all chains
   * - ``s_tx_data``
     - in
     - 32*NUM_CHAINS
     - input samples from the upconverter
   * - ``m_tx_valid``
     - out
     - 1
     - ``s_tx_valid`` delayed by the pipeline latency
   * - ``m_tx_data``
     - out
     - 32*NUM_CHAINS
     - output samples to the DAC link
   * - ``s_obs_data``
     - in
     - 32*NUM_OBS
     - observation receiver samples, one per cycle
   * - ``m_obs_sel``
     - out
     - 6*NUM_OBS
     - chain select of each observation switch
   * - ``m_obs_en``
     - out
     - NUM_OBS
     - switch enable of each observation switch
   * - ``slot_strobe``
     - in
     - 1
     - one-cycle pulse at each slot start
   * - ``dl_gate``
     - in
     - 1
     - high during downlink periods
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1 each
     - APB4 control
   * - ``s_apb_paddr``
     - in
     - 16
     - byte address; bits 1:0 are ignored
   * - ``s_apb_pwdata``
     - in
     - 32
     - write data
   * - ``s_apb_pstrb``
     - in
     - 4
     - write byte strobes
   * - ``s_apb_pprot``
     - in
     - 3
     - protection type; accepted and not used
   * - ``s_apb_prdata``
     - out
     - 32
     - read data
   * - ``s_apb_pready``
     - out
     - 1
     - transfer done
   * - ``s_apb_pslverr``
     - out
     - 1
     - transfer refused
   * - ``m_axi_aw*``
     - out/in
     - AXI4
     - ``awid[3:0]``, ``awaddr[31:0]``, ``awlen[7:0]``, ``awsize[2:0]``,
       ``awburst[1:0]``, ``awlock``, ``awcache[3:0]``, ``awprot[2:0]``,
       ``awqos[3:0]``, ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     - AXI4
     - ``wdata[127:0]``, ``wstrb[15:0]``, ``wlast``, ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     - AXI4
     - ``bid[3:0]``, ``bresp[1:0]``, ``bvalid``, ``bready``
   * - ``m_axi_ar*``
     - out/in
     - AXI4
     - same fields as the write address channel
   * - ``m_axi_r*``
     - in/out
     - AXI4
     - ``rid[3:0]``, ``rdata[127:0]``, ``rresp[1:0]``, ``rlast``,
       ``rvalid``, ``rready``
   * - ``irq``
     - out
     - 1
     - level interrupt, OR of enabled status bits
   * - ``s_temp_valid``
     - in
     - 1
     - a temperature reading is offered
   * - ``s_temp_chain``
     - in
     - 6
     - chain of the reading
   * - ``s_temp_value``
     - in
     - 12
     - temperature, signed, 1/8 degree C per LSB

Every output except the handshake outputs named under Clock and reset is
driven from a flop. The AXI identifiers are always zero,
``awsize`` and ``arsize`` are 4 (16 bytes), ``awburst`` and ``arburst`` are
INCR, and cache, lock, prot and qos are zero.

Transmit path
-------------

A sample entering ``s_tx_data`` in cycle ``k`` leaves ``m_tx_data`` in cycle
``k + 96``, on every chain, in every setting and in both variants. The path
never stalls. A cycle with ``s_tx_valid`` low carries a zero sample on every
chain, and ``m_tx_valid`` repeats ``s_tx_valid`` 96 cycles later. The output
of such a sample is not sent: ``m_tx_data`` is zero in every cycle in which
``m_tx_valid`` is low, although the zero sample still enters the memory taps
and the CFR of the samples around it. The zero sample passes the CFR like any
other, so its clipper output ``z`` and envelope ``u``, which can carry the
pulse tails of nearby peaks, are the actuator input of that sample (Actuator
arithmetic) and enter the taps of the samples after it. The one exception is
the first three cycles of a reset, in which ``m_tx_valid`` is already low and
``m_tx_data`` still carries the output of the transmit path (Clock and reset).

.. list-table:: Latency segments
   :header-rows: 1

   * - Segment
     - Cycles
   * - input register
     - 1
   * - CFR stage 1
     - 40
   * - CFR stage 2
     - 40
   * - hard clipper (clamped envelope after 3)
     - 6
   * - neighbor transport
     - 1
   * - actuator, from clipped sample to predistorted sample
     - 7
   * - output gating register
     - 1
   * - total
     - 96

The actuator reads its LUTs from the clipper's envelope, which is ready three
cycles before the clipped sample, so the two overlap. The latency is the same
with ``CFR_SHAPE.EN`` high or low, because the complex pulse product takes
the cycles of the real one.

Slot boundary and commit
------------------------

Every pulse on ``slot_strobe`` defines a boundary sample B. If the strobe is
high in cycle ``t``, B is the sample on ``s_tx_data`` in cycle ``t + 32``.
Swaps and rollbacks of LUT banks take effect at every boundary. A boundary at
which a commit is applied is a commit boundary.

Every live setting has a shadow copy, written over APB, and an active copy
used by the logic. Writing ``COMMIT`` requests a commit with the written
generation count. At the next strobe the active copies load from the shadow
copies and ``ACTIVE_GEN`` takes the written count. A strobe in the same cycle
as the completing ``COMMIT`` write does not apply it, and the commit waits for
the following strobe. Every sample before B is computed with the old active
copy of every setting and every sample from B on with the new one, in every
unit.

The commit stays pending from the write until 136 cycles after the strobe
that applied it, by which time B has passed the last point of use at the
output. While a commit is pending:

* a write to any shadow register or pulse table is refused with ``PSLVERR``
  and leaves the register unchanged,
* a second write to ``COMMIT`` is refused with ``PSLVERR`` and changes
  nothing,
* other registers and commands are served as usual.

When pending clears, ``IRQ_STATUS.COMMIT`` is set.

Shadow registers are the CFR settings (``CFR_THR1``, ``CFR_THR2``,
``CFR_WIN``, ``CLIP_LEVEL``), the temperature settings (``TEMP_GRID``,
``TEMP_HYST``), both pulse tables, the pulse shaping settings
(``CFR_SHAPE``, ``CAR_CTRL``, ``CAR_FREQ``, ``CAR_WEIGHT``), and ``CH_CTRL``
and ``CH_ENV`` of every chain. While ``CFR_SHAPE.EN`` is set in the shadow
copy, a ``COMMIT`` write can be held until the pulse synthesis ends (Pulse
synthesis and commit hold).

CFR arithmetic
--------------

The CFR is bit-exact to the following description. All shifts of signed
values are arithmetic and round toward minus infinity unless a rounding term
is shown. ``round(v)`` in a table definition is ``floor(v + 0.5)``. ``p(x) = xi^2 + xq^2`` is a 32-bit unsigned value.

Reciprocal square root
~~~~~~~~~~~~~~~~~~~~~~

For ``p > 0`` let ``e = floor(clz32(p) / 2)``, ``m = p << 2e`` and
``idx = m[31:25]`` (32 to 127). Then ``R = round(2^16 / sqrt((idx + 0.5) /
128))``, an 18-bit value, and ``1/sqrt(p)`` is approximately ``R * 2^(e -
32)``. The generated table is ``gd_rsqrt_table``.

Peak detection
~~~~~~~~~~~~~~

Each stage ``s`` has a threshold ``T`` (``CFR_THRs``) and a window length
``W`` of 1, 3 or 5 (``CFR_WIN``). With ``p(n)`` the power of the stage input
sample ``x(n)``, sample ``n`` is a peak when ``p(n) > T*T`` and

* for W = 3: ``p(n) > p(n-1)`` and ``p(n) >= p(n+1)``,
* for W = 5: additionally ``p(n) > p(n-2)`` and ``p(n) >= p(n+2)``.

Ties therefore go to the earlier sample. Threshold and window follow the
commit boundary by the index of the peak sample ``n``.

Cancellation amplitude
~~~~~~~~~~~~~~~~~~~~~~

For a peak with ``(R, e)`` from ``p(n)``::

   k   = (T * R) >> (17 - e)
   g   = 2^15 - min(k, 2^15)
   c_i = (x_i(n) * g) >> 15
   c_q = (x_q(n) * g) >> 15

Allocators and pulse
~~~~~~~~~~~~~~~~~~~~

Each stage of each chain has 8 allocators. A peak at ``n`` claims the free
allocator of lowest index. An allocator claimed by a peak at ``n`` is free
again for a peak at ``n + 64`` or later. The claimed pulse contributes to the
samples ``n - 32`` to ``n + 31``. When every allocator is busy the peak is
not cancelled and the chain's overflow count (``CH_OVF``) increments.

The stage's active pulse table holds 33 complex taps ``h(j)``, ``j = 0..32``,
each with a signed 16-bit real part ``h_re`` and a signed 16-bit imaginary
part ``h_im`` (complex Q1.15). With ``CFR_SHAPE.EN`` low the table is
``h(j) = (H[j], 0)``, where ``H[0..32]`` is the stage's pulse table
(``H[0]`` is the peak tap). The tap of a pulse claimed by the peak at ``n``
for sample ``m = n + j`` is::

   t(j) = h(j)          for j = 0..31
   t(j) = conj(h(-j))   for j = -32..-1

With ``c = (c_i, c_q)`` the cancellation amplitude of the peak, the stage
output is::

   acc_i(m) = sum over live pulses of c_i * t_re - c_q * t_im
   acc_q(m) = sum over live pulses of c_i * t_im + c_q * t_re
   y_i(m)   = sat16(x_i(m) - ((acc_i(m) + 2^14) >> 15))
   y_q(m)   = sat16(x_q(m) - ((acc_q(m) + 2^14) >> 15))

The sums are exact. Note that ``t_im`` of a negative ``j`` can be +32768.
With every imaginary tap 0 this is the real pulse ``h(j) = H[|j|]``.

At a commit boundary B, a peak at ``n`` with ``B - 31 <= n <= B + 31`` claims
no allocator and is not counted as an overflow, because its pulse would span
samples on both sides of B. The pulse table follows the commit boundary by the
peak index, so a pulse is generated entirely from one table.

Cancellation energy
~~~~~~~~~~~~~~~~~~~

Each stage ``s`` of each chain sums the energy of the peaks that claim an
allocator over a slot. Every peak that claims one adds
``(c_i^2 + c_q^2) >> 16`` to a 32-bit sum that saturates at ``2^32 - 1``.
The slot of a boundary B holds the peaks at ``n`` with ``B_prev <= n < B``,
where ``B_prev`` is the boundary before it, and the first slot after reset
starts with the first sample. Peaks that claim nothing (blackout at a commit
boundary, overflow, ``CH_CTRL.CFR_EN`` low) add nothing.

``CH_CANCEL1`` and ``CH_CANCEL2`` read the sum of stage 1 and 2 for the most
recent slot that has ended at the stage, and read 0 until the first slot has
ended. For a strobe in cycle ``t``, the sums of the slot ending at its B
replace the previous ones in cycle ``t + 42`` (stage 1) and ``t + 82``
(stage 2). A read whose setup phase is in cycle ``t + 82`` or later returns
both new sums.

Hard clipper
~~~~~~~~~~~~

With ``C`` the clip level (``CLIP_LEVEL``) and ``p = p(y)`` of the stage 2
output, if ``p > C*C``::

   k    = (C * R) >> (17 - e)
   s    = min(k, 2^15 - 1)
   z_i  = (y_i * s) >> 15
   z_q  = (y_q * s) >> 15

and the chain's clip count (``CH_CLIP``) increments. Otherwise ``z = y``. The
clipper also produces the envelope ``u = min(p, C*C, 2^31 - 1)`` for the
actuator.

CFR bypass
~~~~~~~~~~

With ``CH_CTRL.CFR_EN`` low, ``z = x`` (the CFR input) and
``u = min(p(x), 2^31 - 1)``. No peak, overflow or clip is counted.

Noise-shaped pulse
~~~~~~~~~~~~~~~~~~

With ``CFR_SHAPE.EN`` set, each stage uses a complex pulse made of one
shifted and weighted prototype per carrier. Carrier ``k`` (0 to 3) has an
enable, a frequency offset ``phi_k`` (``CAR_FREQ``), a prototype
``P_(b_k)`` selected by ``CAR_CTRL.PROTO`` (``P_0`` is the ``PULSE1`` table
and ``P_1`` the ``PULSE2`` table) and a weight ``a_(s,k)`` for each stage
``s`` (``CAR_WEIGHT``). The taps are computed from the shadow copies into the
shadow complex table, which ``CPULSE1`` and ``CPULSE2`` read.

The sine table is ``Q[i] = round(32768 * sin(2*pi*i/1024))`` for i = 0..256,
unsigned, so ``Q[0] = 0`` and ``Q[256] = 32768``. For a 10-bit phase index
``n`` with ``q = n[9:8]`` and ``r = n[7:0]``, ``S(n)`` is ``Q[r]``,
``Q[256 - r]``, ``-Q[r]`` and ``-Q[256 - r]`` for q = 0, 1, 2 and 3, and
``C(n) = S((n + 256) mod 1024)``. Tap ``j`` (0 to 32) of stage ``s`` is::

   p      = (phi_k * j) mod 2^24                 unsigned
   n      = ((p + 2^13) >> 14) mod 1024
   w      = (a_(s,k) * P_(b_k)[j]) >> 15         P signed, a unsigned
   acc_re = sum over enabled carriers k of w * C(n)
   acc_im = sum over enabled carriers k of w * S(n)
   h_s(j) = (sat16((acc_re + 2^14) >> 15), sat16((acc_im + 2^14) >> 15))

The sums are exact, and ``sat16`` limits to -32768..32767. With no carrier
enabled every tap is 0. One enabled carrier with ``phi = 0``, weight 0x8000
and ``PROTO = s - 1`` gives ``h_s(j) = (H[j], 0)`` with ``H`` the pulse table
of stage ``s``.

At a commit, the active complex table of stage ``s`` loads ``h_s`` from the
shadow complex table when the shadow ``CFR_SHAPE.EN`` is 1, and
``(H[j], 0)`` from the stage's pulse table otherwise. It follows the commit
boundary by the peak index as the pulse table does (Allocators and pulse).
With the shadow ``EN`` low no synthesis runs and no ``COMMIT`` is held, so
every output and every cycle is that of the real pulse tables.

Pulse synthesis and commit hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An accepted write to ``CAR_CTRL``, ``CAR_FREQ``, ``CAR_WEIGHT``, ``PULSE1``,
``PULSE2`` or ``CFR_SHAPE`` that leaves the shadow ``CFR_SHAPE.EN`` at 1
starts the synthesis over and abandons a synthesis still running. If the
write completes in cycle ``w``, ``COMMIT_STATUS.PULSE_STALE`` reads 1 from
cycle ``w + 1``. The synthesis takes 272 cycles, and ``PULSE_STALE`` reads 0
from cycle ``w + 273`` unless a later write has started another. A
``CFR_SHAPE`` write that clears ``EN`` abandons a running synthesis, and
``PULSE_STALE`` reads 0 from the cycle after the write completes.

A ``COMMIT`` write whose setup cycle finds ``PULSE_STALE`` set is held with
``PREADY`` low. The first cycle in which ``PULSE_STALE`` reads 0 is taken as
its setup cycle, and it completes in the next cycle under the usual rules.
The longest hold is 272 cycles: a ``COMMIT`` set up in cycle ``w + 1``
completes in cycle ``w + 274`` instead of ``w + 2``. A commit with ``EN``
set therefore always loads a complete synthesis of the shadow settings it
commits.

``CPULSE1`` and ``CPULSE2`` read while ``PULSE_STALE`` is set, or after a
synthesis was abandoned by clearing ``EN``, return taps that are not
defined.

Actuator arithmetic
-------------------

The actuator input of chain ``c`` is ``x(n) = z(n)``, the clipper output. Its
output is::

   y(n) = sum over branches b of d_b(n) * G_b(n)

LUT address
~~~~~~~~~~~

From the envelope ``u(n)`` and the chain's shift ``ENV_SHIFT``::

   v    = min(u << ENV_SHIFT, 2^31 - 1)
   idx  = v[30:25]
   frac = v[24:15]

An envelope at or above ``2^(31 - ENV_SHIFT)`` reads the top of the last
segment, so the predistorter holds its gain over those samples and cannot
expand the peaks that the PA compresses most. Software sets ``ENV_SHIFT`` to
the largest value for which the squared peak amplitude of the actuator input
stays below ``2^(31 - ENV_SHIFT)``.

.. list-table:: ENV_SHIFT used by software
   :header-rows: 1

   * - Actuator input
     - Amplitude at the top of the LUT
     - ``ENV_SHIFT``
   * - 100 MHz OFDM at -15 dBFS with the CFR bypassed
     - 0.71 of full scale, 12 dB above the rms
     - 2
   * - clipper on at a level ``C`` of 16,383 or less
     - 0.5 of full scale
     - 3

The reset value 0 keeps every envelope in range and places the -15 dBFS
signal in the first 17 entries.

Branches
~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Branch b
     - Data d_b(n)
     - Address from
   * - ``3q + m`` for q = 0..3, m = 0..2
     - ``x(n - q)``
     - ``u(n - q - m)``
   * - 12
     - ``xA(n)``
     - ``u(n)``
   * - 13
     - ``xA(n - 1)``
     - ``u(n - 1)``
   * - 14
     - ``xB(n)``
     - ``u(n)``
   * - 15
     - ``xB(n - 1)``
     - ``u(n - 1)``

``xA`` and ``xB`` are the actuator inputs of the neighbor chains A and B at the
same sample index. A neighbor sample is zero when that neighbor is disabled or
muted for that sample.

Interpolation and sum
~~~~~~~~~~~~~~~~~~~~~

A LUT word is 64 bits: ``[15:0]`` value I, ``[31:16]`` value Q, ``[47:32]``
slope I and ``[63:48]`` slope Q, each signed Q2.14. For branch ``b``::

   G_i = L_i[idx] + ((S_i[idx] * frac) >> 10)
   G_q = L_q[idx] + ((S_q[idx] * frac) >> 10)
   P_i = d_i * G_i - d_q * G_q
   P_q = d_i * G_q + d_q * G_i
   y_i = sat16((sum_b P_i + 2^13) >> 14)
   y_q = sat16((sum_b P_q + 2^13) >> 14)

Every product is exact and the sum is exact before the rounding shift. When
either component saturates the chain's saturation count (``CH_SAT``)
increments.

All 16 words for one output sample are read from one physical bank, the
chain's active bank for that sample. When DPD is off for a sample (the
working ``CH_CTRL.DPD_EN`` is low or the active bank is not valid) the output
is ``y(n) = x(n)`` and nothing is counted.

Output gating
~~~~~~~~~~~~~

``m_tx_data`` of a chain is zero when the chain is disabled
(``CH_CTRL.ENABLE`` low, following the commit boundary) or muted. A mute takes
effect on the sample that leaves in the cycle after the mute is raised, and
the first sample sent again is the one that leaves in the cycle after the mute
is dropped.

LUT banks
---------

Each chain has three physical LUT banks of 16 branches by 64 words. A role
triple names the active, shadow and last-good bank, always a permutation of
0, 1 and 2, with a valid bit per role. The active bank also has a judged bit,
set when an observation of that bank has passed the guard. The shadow has a
state: empty, building or ready. After reset the roles are (0, 1, 2), all
valid and judged bits are clear and the shadow is empty.

.. list-table:: Events at a boundary, in the actuator read of sample B
   :header-rows: 1

   * - Event
     - Condition
     - New roles (active, shadow, last-good) and bits
   * - rollback
     - a rollback is pending
     - (L, S, A); active valid, shadow and last-good invalid, judged set
   * - swap
     - no rollback pending, shadow ready, active valid and judged
     - (S, L, A); active valid, last-good valid, judged clear
   * - swap
     - no rollback pending, shadow ready, active invalid or not judged
     - (S, A, L); active valid, last-good keeps its valid bit, judged clear
   * - none
     - otherwise
     - unchanged

A swap, a rollback or an invalidation increments the chain's 8-bit bank
generation (``CH_STATUS.BANK_GEN``), and a swap or rollback empties the
shadow. A rollback restores a bank
that passed an observation, so it comes back judged.

For a strobe in cycle ``t`` the boundary read of sample B is made in cycle
``t + 121`` (B + 89). The banks take the read address and the new roles at the
edge that ends this cycle, so the read of B already uses the new active bank.
A field is said to change in cycle c when c is the first cycle in which it
shows the new value.

.. list-table:: Boundary timing for a strobe in cycle t
   :header-rows: 1

   * - Cycle
     - Event
   * - ``t + 32``
     - B is on ``s_tx_data``
   * - ``t + 121``
     - boundary read of B, in which the swap or rollback is decided
   * - ``t + 122``
     - the roles, the valid and judged bits, ``SHADOW``, ``RB_PENDING`` and
       ``BANK_GEN`` of ``CH_STATUS`` change
   * - ``t + 123``
     - ``CH_UPDATES`` counts the swap or rollback, and ``PROBATION`` is set
       by a swap of a chain with a stored metric or cleared by a rollback
   * - ``t + 124``
     - ``IRQ_STATUS.SWAP`` or ``IRQ_STATUS.ROLLBACK`` is set
   * - ``t + 128``
     - B leaves ``m_tx_data``, the first output sample computed from the new
       active bank

A rollback request whose generation is not the chain's generation is dropped
as stale (Guard verdict). Otherwise it is accepted when last-good is valid and
no rollback is pending, and refused with ``CH_STATUS.RB_REFUSED`` set when
not. Acceptance cancels a ready shadow and aborts a build in progress for that
chain in the cycle of acceptance, and the builder writes no further word of
it. An init, image load or adaptive update whose result is cancelled or whose
build is aborted this way shows ``CH_STATUS.RESULT`` 7 (superseded), and the
chain of such an update leaves flight. A step cancelled or aborted this way
shows its result in ``CH_TSTAT.STEP_RESULT`` alone and leaves ``RESULT`` as it
was (When a step runs). A second rollback is
refused until a swap has made last-good valid again.

A judge or rollback request raised in cycle ``r`` reaches the banks in cycle
``r + 1`` and is answered in that cycle. It is compared with the generation,
roles and valid bits that hold after a boundary read or an invalidation in
the same cycle. The guard raises the request of a strobe over a limit in
cycle ``t + 4`` for a strobe in cycle ``t``, and that of a
``CH_CMD.ROLLBACK`` write in cycle ``w + 2``, ``w`` being the cycle in which
the write completes.

.. list-table:: Answer to a request raised in cycle r
   :header-rows: 1

   * - Cycle
     - Event
   * - ``r + 1``
     - the banks accept, refuse or drop the request as stale, and an
       accepted rollback cancels a ready shadow or aborts a build
   * - ``r + 2``
     - ``RB_PENDING`` is set after an acceptance, ``SHADOW`` shows empty
       after a cancel or abort, and ``JUDGED`` is set after a judge
   * - ``r + 3``
     - ``RB_REFUSED`` is set after a refusal and ``STALE`` after a stale drop

An accepted rollback is applied at the first boundary read in cycle
``r + 2`` or later. A request raised in cycle ``t + 119`` or earlier is
therefore applied at the boundary of a strobe in cycle ``t``, and a request
raised in cycle ``t + 120`` reaches the banks in the cycle of that boundary
read and is answered after it.

The builder writes only the shadow bank. A write to the active bank, or to the
shadow while it is ready, is never made. A build that starts while the shadow
is ready replaces the waiting result, which then shows as superseded
(``CH_STATUS.RESULT`` 7) whichever job built it. A replaced step is the one
step that sets ``RESULT``, and its ``CH_TSTAT.STEP_RESULT`` stays 1. A build
that would start in the cycle of the chain's boundary read waits one cycle.

With the builder idle and no job waiting in its order, the banks take the
start of an init whose ``CH_CMD`` write completes in cycle ``w`` in cycle
``w + 5``, or in cycle ``w + 6`` when ``w + 5`` is the chain's boundary read.
Until then the init waits in the builder's queue. An invalidation in a cycle
up to and including the one in which the banks take the start therefore
leaves the init queued, and it is built after the invalidation, while an
invalidation in a later cycle aborts its build.

``CH_STATUS.SHADOW`` shows the shadow bank alone. An init or image load that
waits in the builder's queue leaves it as it was, that is, empty, ready with
an earlier result, or building a job of the chain that started before it.
It shows building from the cycle after the banks take the start of the init's
or image's own build. An init or image load whose build completes, and the
swap that brings it in, leave ``CH_STATUS.RESULT`` unchanged, so after an
init that replaces nothing ``RESULT`` still shows the last result of the
chain (0 after reset). ``RESULT`` shows 7 for an init or image load when its
build is dropped at its start, aborted, or replaced by a later build.

Every update job carries the bank generation of the capture it was solved
from, and every step job the generation of the cycle it was handed to the
builder. When the builder starts such a job and the chain's generation is no
longer that generation, the job is dropped without a build, with
``CH_STATUS.RESULT`` 5 (stale capture) for an update and
``CH_TSTAT.STEP_RESULT`` 3 for a step. A generation change while the job
builds aborts it like a rollback.

A job whose build would start while a rollback of its chain is pending, from
the cycle in which the rollback is accepted until the boundary that applies
it, is dropped without a build. The generation check comes first, so an
update whose generation is no longer the chain's is dropped as stale.
Otherwise an init, an image load or an adaptive update ends with
``CH_STATUS.RESULT`` 7 (superseded). Nothing of it is written into the
shadow bank or its coefficient set, the shadow stays empty, and the boundary
applies the rollback alone, so ``CH_UPDATES`` counts the rollback and no
swap. Such a job that reaches its start after that boundary is built as
usual, unless its generation is then stale. Steps follow their own rules
(When a step runs).

A commit that changes a chain's ``ENV_SHIFT`` or neighbor offsets clears all
three valid bits of that chain, empties the shadow and drops a pending
rollback, so the chain stays in DPD bypass until an init or image load builds
and swaps a new active bank. The banks are invalidated in cycle ``t + 2`` for
the strobe in cycle ``t`` that applies the commit, ahead of its boundary, and
the valid bits, ``SHADOW`` and ``BANK_GEN`` of ``CH_STATUS`` change in cycle
``t + 3``. The chain is already in DPD bypass then, because its ``CH_ENV``
can be written only with ``DPD_EN`` low in both copies. An init written with
the builder idle in cycle ``t - 3`` or later is built after the invalidation,
and one written in cycle ``t - 4`` or earlier is aborted by it. The invalidation aborts a build of the chain in
progress, of any job. An init or image load that the banks have not yet
taken waits in the builder's queue and is built after it, while an update or
step is then dropped as stale at its start.

Coefficients and LUT build
--------------------------

A coefficient set holds 40 complex coefficients, each 32-bit signed Q8.24 for
I and Q. Every physical bank of every chain has its own set, kept with the
bank. Column ``j`` of the basis belongs to branch ``b(j)`` and order
``k(j)``.

.. list-table:: Basis columns
   :header-rows: 1

   * - Columns
     - Branch
     - Orders
   * - 0..6
     - 0 (q 0, m 0)
     - 1, 2, 3, 4, 5, 6, 7
   * - 7..11
     - 3 (q 1, m 0)
     - 1, 2, 3, 4, 5
   * - 12..16
     - 6 (q 2, m 0)
     - 1, 2, 3, 4, 5
   * - 17..21
     - 9 (q 3, m 0)
     - 1, 2, 3, 4, 5
   * - 22, 23
     - 1 (q 0, m 1)
     - 3, 5
   * - 24, 25
     - 4 (q 1, m 1)
     - 3, 5
   * - 26, 27
     - 7 (q 2, m 1)
     - 3, 5
   * - 28, 29
     - 10 (q 3, m 1)
     - 3, 5
   * - 30
     - 2 (q 0, m 2)
     - 3
   * - 31
     - 5 (q 1, m 2)
     - 3
   * - 32
     - 8 (q 2, m 2)
     - 3
   * - 33
     - 11 (q 3, m 2)
     - 3
   * - 34, 35
     - 12 (A, q 0)
     - 1, 3
   * - 36
     - 13 (A, q 1)
     - 1
   * - 37, 38
     - 14 (B, q 0)
     - 1, 3
   * - 39
     - 15 (B, q 1)
     - 1

No two columns are equal, because order 1 appears only on unlagged envelopes.

The power table holds ``P_k[j] = round(2^17 * (j/64)^((k-1)/2))`` for
``k = 1..7`` and ``j = 0..64`` (unsigned Q1.17) and
``D_k[j] = P_k[j+1] - P_k[j]`` for ``j = 0..63``. It is the generated module
``gd_power_table``. The builder evaluates every branch ``b`` and entry ``j``::

   L[j] = sat16((sum over columns of b of w * P_k[j] + 2^26) >> 27)
   S[j] = sat16((sum over columns of b of w * D_k[j] + 2^26) >> 27)

separately for I and Q, and writes word ``{S_q, S_i, L_q, L_i}``. A branch with
no column is written as zero.

The identity set has column 0 equal to 1.0 (``0x01000000``) and every other
coefficient zero, so branch 0 holds the value 1.0 with zero slope and the
actuator passes its input unchanged.

The solver's basis value for column ``j`` at sample ``n`` is
``d_b(n) * (P_k[idx] + ((D_k[idx] * frac) >> 10))`` with ``idx`` and
``frac`` of the branch's address, so the actuator is linear in the
coefficients up to the LUT rounding. The solver uses the actuator's own
envelope ``u(n)`` of every captured sample. The capture records with each
actuator input sample whether the clipper hit it, and the envelope is taken
as ``min(C*C, 2^31 - 1)`` for a sample that was clipped and as
``min(p(x), 2^31 - 1)`` for every other sample, with ``C`` the clip level of
the capture. Both equal the clipper's ``u`` of that sample, with the CFR on or
bypassed.

Observation loop
----------------

Scheduling
~~~~~~~~~~

A chain is eligible when it is enabled, its DPD and adaptation are enabled
(``CH_CTRL``), its active bank is valid, it is neither muted nor faulted, the scheduler is enabled
(``OBS_CTRL.ENABLE``), and it is not in flight. A chain is in flight from its
pick until its observation ends without an update (abort, stale capture,
withheld update, failed verdict after its rollback takes effect) or its update
is swapped in. A swap or rollback of the chain that comes after its capture and
before its verdict does not end it, because the capture is then discarded as
stale at the verdict. An observation input picks among the eligible chains it
serves:

1. a chain held for a verdict recheck,
2. then another flagged chain (a rollback took effect, or a verdict recheck
   that needs share credit),
3. then a software-forced chain (``CH_CMD.FORCE``),
4. then the chain with the oldest last observation.

Within a class the lowest chain index wins ties. At most one pick of classes
2 and 3 is made per ``OBS_CTRL.SHARE`` oldest picks (default 16). The
scheduler leaves reset with one credit at hand, so the first pick of class 2
or 3 needs no oldest pick before it. An oldest pick of a chain whose abort
count is not zero (a retry) earns no share credit,
because otherwise a flagged or forced pick could follow every retry. A pick of
class 1 needs no share credit, uses none and earns none.

A failed verdict on a completed capture raises a verdict recheck of class 1
when the pick of that capture was not itself of class 1. Every pick of class
1 therefore follows a completed pick of the same chain in another class, so a
chain gets at most one per pick of its own. A failed verdict on the capture of
a class 1 pick raises a flag of class 2. Every other flag is of class 2 as
well, in particular the flag raised when a rollback requested by
``CH_CMD.ROLLBACK``, by a mute on probation, or by an overrange fault or a
renewal on probation takes effect, because software could otherwise cycle a
few chains through rollbacks and keep the other chains from being picked. A
failed verdict answered in the cycle in which another rollback of the chain
takes effect judged a set that this rollback removes, and it raises a flag of
class 2 only.

The recheck flag and the force are requests that the scheduler holds for each
chain until the chain is picked, and a held flag keeps its class. The
scheduler holds the flag raised at a failed verdict, while the chain is in
flight, and the one raised when a rollback of the chain takes effect. A chain
can hold flags of both classes, and is then taken in class 1. A flag raised
outside flight for another reason (an overrange fault or a renewal on
probation) is not held, so a chain whose rollback is still pending is not
rechecked on the set about to be replaced. A ``CH_CMD.FORCE`` is held from
its write, so a force on a chain that is in flight or not eligible, or written
while ``OBS_CTRL.ENABLE`` is low, waits for the chain to become eligible. Any
pick of the chain ends all of its requests, an oldest pick included, and a
capture of that pick that aborts gives them back, so an aborted recheck is
picked again as a recheck. A verdict recheck comes back in class 2, and every
other request in its own class. A held request is cancelled when, after it was
raised, one of these happens to the chain:

* a commit clears its ``CH_CTRL`` enable, DPD or adaptation bit,
* the guard mutes it,
* it is faulted on overrange,
* its active bank becomes invalid (invalidation).

A request raised while the chain is already disabled, muted or faulted is
held, and the chain is picked for it once it is eligible again. A held flag of
class 2 and a held force do not bypass the share rule. The chain is taken in
class 2 or 3 only when a share credit is available, and until then it can
still be taken as the oldest pick, which ends its requests and earns credit
like any oldest pick. A held force waits behind every held flag of its input.

An aborted chain keeps its age for ``T = 2`` consecutive aborts of any cause.
At its third consecutive abort its age is renewed as if it had been observed,
its abort count restarts, ``CH_STATUS.RENEWED`` is set and
``IRQ_STATUS.RENEWED`` is raised. A completed capture also restarts the abort
count. With N the number of eligible chains that an input serves and
``R = OBS_CTRL.SHARE``, every eligible chain is picked within::

   P = (1 + T) * N + ceil(N / R)

picks of becoming eligible that are not of class 1, whatever the pattern of
aborts, failed verdicts, rollbacks and flagged and forced requests. The
picks of class 1 in the same wait are at most the other chains of the input
that hold a verdict recheck or are in flight with a completed capture of a
pick not of class 1 when the wait starts, plus the completed picks of other
chains in the wait that are not of class 1.

An aborted pick lasts about ``OBS_SETTLE + OBS_CDELAY + 4096`` cycles at
most (``t_abort``), and a pick that completes its capture lasts one capture
plus the alignment and solve of the chain (``t_obs``). With the downlink gate
held open and no failed verdict at the input, a chain is updated within::

   P_full * t_obs + P_abort * t_abort + slot

cycles, with ``P_full = N + ceil(N / R)``, ``P_abort = T * N`` and ``slot``
the strobe period, because a swap waits for a boundary. With one input and
the default settings ``t_obs`` is at most 40,100 cycles (``t_obs1``), and with
64 chains the bound is ``68 * 40,100 + 128 * 5,375 + 184,320``, about 3.60 M
cycles. A failed
verdict on another chain adds at most one full pick, its verdict recheck, to
the wait.

With two inputs the solver is the bottleneck. It accumulates one stream at a
time and takes one sample every 7 cycles, because each of its 128 lanes forms
7 of the 861 sums of a sample. A stream of 3,840 samples occupies it from its
grant to the next grant for at most::

   t_solve = 3,840 * 7 + 112 + 42 = 27,034

cycles. The 112 cycles drain the lanes into the factorization store, and the
42 cycles are the pipeline and the hand-over: up to 10 from the grant to the
header item at the next 7-cycle step, 29 from the last sample through the
basis and lane pipeline to the start of the drain, and 3 after the drain. The
factorization of a stream runs while the next one accumulates. While the
solver alternates between the inputs, each input gets a grant every
``2 * t_solve`` cycles, and the capture and alignment of its next pick are
hidden behind the accumulation of the other input, so ``t_obs`` is
``2 * t_solve``, 54,068 cycles. An input's next stream is ready at least
``2 * t_solve - t_obs1`` = 13,968 cycles before its grant, which hides up to
two retries of the input (``2 * 5,375``) between two completed captures.

When the streams of both inputs reach an idle solver close together, the
later one waits for the whole accumulation of the other, and its own capture,
alignment and solve are no longer hidden. This is the case at the first picks
of a run, whose captures end in the same cycle on both inputs. Such a pick
takes up to ``t_obs1 + t_solve`` = 67,134 cycles, and it starts from a
capture end less than ``t_obs1 - t_solve`` = 13,066 cycles from a capture end
of the other input.
While the solver alternates, the capture ends of the two inputs are
``t_solve`` apart, so such a pick follows only a time in which the solver was
idle: the start of a run, a completed capture that the solver does not
accumulate (failed verdict, stale or low drive), or more than two retries of
an input between completed captures. With two inputs, no failed verdict at
either input and at most two retries between completed captures, a chain is
therefore updated within::

   P_full * 2 * t_solve + (t_obs1 - t_solve) + slot

cycles, ``34 * 54,068 + 13,066 + 184,320`` = 2,035,698 at 64 chains. A failed
verdict on another chain adds one more such pick, and its verdict recheck when
the chain is served by the same input.

A failed verdict of the chain in the interval adds the rollback boundary and
a second pick. The chain stays in flight until its rollback takes effect at
the next boundary, at most ``slot`` after the verdict, and is then eligible
with its verdict recheck held. Only the decision made in the cycle in which
the chain became eligible can still pick another chain, so the recheck is
picked within::

   P_r = 2

picks of its input after its rollback takes effect, its own included, plus
one for each chain of a lower index at that input that holds a verdict
recheck. A held flag of class 2, such as the flag of a rollback requested by
software or a verdict recheck whose capture aborted, is picked within::

   P_f = min(P, (1 + T) * (R + L + 1) + 1)

picks not of class 1 after the chain becomes eligible with it, with L the
number of other chains of the input whose abort count is not zero when the
wait starts or that are picked for a verdict recheck in the wait, as long as
no chain of a lower index at that input holds a flag of class 2. Each such
flag can put R more oldest picks ahead of it, and P holds in every case.

With the downlink gate held open, no other failed verdict at the input and a
recheck whose capture completes, the update that follows is swapped in
within::

   (P_full + 2) * t_obs + P_abort * t_abort + 2 * slot

cycles of the previous update, with one full pick for a pick that is under
way or decided when the chain becomes eligible and one for the recheck, and
one ``slot`` each for the rollback and for the swap. With two inputs
``t_obs`` is ``2 * t_solve`` and the retries are hidden, and
``2 * (t_obs1 - t_solve)`` is added for two picks that wait for a whole
accumulation, at the start of the run and after the failed verdict, whose
capture the solver skips. A failed verdict at the other input adds one more
such pick. At the default settings the bounds are:

.. list-table::
   :header-rows: 1

   * - Chains and inputs
     - ``P``, ``P_r``, ``P_f`` with L = 0 (picks)
     - Bound with one failed verdict (cycles)
     - Target (cycles)
   * - 64 chains, one input (N = 64)
     - 196, 2, 52
     - ``70 * 40,100 + 128 * 5,375 + 2 * 184,320``, 3,863,640
     - 4,000,000
   * - 64 chains, two inputs (N = 32 each)
     - 98, 2, 52
     - ``36 * 54,068 + 2 * 13,066 + 2 * 184,320``, 2,341,220
     - 2,200,000, exceeded

With two inputs an interval with a failed verdict can exceed the target,
because the rollback and the swap after the recheck each wait for a
boundary. The target holds for every interval without a failed verdict.

Switch protocol
~~~~~~~~~~~~~~~

``m_obs_sel`` changes only in a cycle in which ``m_obs_en`` is low. After a
pick, the select changes and ``m_obs_en`` rises in the next cycle. The settle
time of ``OBS_SETTLE`` cycles is counted from the rise. A capture starts in
the first cycle in which settle has elapsed, ``dl_gate`` is high and the
capture buffer is free. Select and enable hold until the capture ends or
aborts, and ``m_obs_en`` then falls for at least one cycle before the select
moves again. A reset is the one exception, because ``m_obs_en`` falls and
``m_obs_sel`` takes its reset value in the same cycle, cycle 3 of the reset
(Clock and reset). The receiver is never sampled while the switch settles or
while ``dl_gate`` is low.

Capture
~~~~~~~

A capture records 4,096 samples of four reference streams at one sample index
(the chain's actuator input and output and the actuator inputs of neighbors A
and B), starting at the capture start, and 4,096 observation samples starting
``OBS_CDELAY`` cycles later. Each capture carries its chain, the chain's bank
generation at the start, and whether each neighbor was live.

A capture aborts, and its chain keeps its age and is picked again, when during
the capture:

* ``dl_gate`` falls,
* an observation sample has an I or Q component at full scale
  (``0x7fff`` or ``0x8000``),
* the chain is disabled or muted,
* a neighbor turns live or stops being live (live means enabled and not
  muted), compared with its state at the capture start, so a neighbor that
  is muted for the whole capture aborts nothing,
* a commit boundary B enters the actuator,
* a swap or rollback of the chain takes effect.

A pick whose chain is disabled, muted or faulted while the switch settles
ends before its capture starts and counts as an abort in ``CH_OBS``, so every
pick counts once there.

An aborted capture leaves in the buffer the samples it has written, over those
of the capture before it, and the export trailer of the buffer then has
``COMPLETE`` low (DMA).

A chain that aborts on overrange ``OBS_CTRL.OVR_LIMIT`` times in a row is
faulted (``CH_STATUS.FAULTED``), reported in ``IRQ_STATUS.FAULT`` and left out
until ``CH_CMD.CLEAR_FAULT``. A completed capture or an abort of another cause
restarts the overrange count, and a renewal does not, so the count carries
across it. If the chain is on probation, the fault counts as a failed verdict
and its rollback is requested. A renewal of a chain on probation whose
overrange count is not zero also counts as a failed verdict, so a bad update
that drives the receiver to full scale is rolled back at the renewal even when
``OVR_LIMIT`` is larger than ``T + 1``.

Alignment
~~~~~~~~~

The aligner correlates the observation with the actuator output over 128 lags
(-64..+63) and takes the largest ``|R|^2``, refines a fractional delay from the
peak and its two neighbors (the fresh estimate), updates the chain's kept
delay estimate from it (Delay estimate), interpolates the observation at the
kept estimate with an 8-tap Farrow filter (the aligned observation ``y~``),
and over a window of 3,840 samples starting at capture index 128 accumulates
``Syy = sum |y~|^2``, ``Sxx = sum |x|^2`` and ``Syx = sum y~ x*``, where
``x`` is the chain's actuator input of the same sample index (Capture). From
these come the complex gain ``G = Syx / Sxx`` and the error metric
``E = 1 - |Syx|^2 / (Syy * Sxx)``, which ``CH_ERR`` reports as an error code
(Error metric code). The solver receives ``x``, ``xA``, ``xB`` and the error
``e`` over the same window, an integer form of ``x - y~ / G`` (Error stream).

With ``o(m)`` the observation sample ``m`` of the capture and ``y(n)`` the
actuator output of sample index ``n``, the correlation at lag ``l`` is::

   R(l) = sum over m = 128..3967 of o(m) * conj(y(m - l))      l = -64..+63

Every ``R(l)`` is exact and then shifted left by one common amount ``s``, the
least for which a component of some ``R(l)``, taken as a 44-bit signed value,
has its two top bits unequal, and at most 28. With ``r_i`` and ``r_q`` bits
[43:28] of the shifted components, the lag power is
``K(l) = r_i^2 + r_q^2``. The peak lag ``lp`` has the largest ``K``, and ties
go to the lower lag. With ``a``, ``b`` and ``c`` the powers at ``lp - 1``,
``lp`` and ``lp + 1``, the fresh estimate in units of ``2^-16`` samples is::

   den     = 2 * (2b - a - c)
   z       = 47 - floor(log2(den))
   rcp     = floor(2^70 / (den * 2^z))
   num     = floor((c - a) * 2^z / 2^23)
   delta   = floor((num * rcp + 2^30) / 2^31)
   d_fresh = lp * 2^16 + delta

``delta`` is 0 when ``lp`` is -64 or +63 or ``den`` is 0.

Delay estimate
~~~~~~~~~~~~~~

The aligner keeps one delay estimate per chain in Q8.16 samples (``d_kept``),
so that a set is evaluated near the delay at which it was learned. With
``d_fresh`` the fresh estimate of a capture and ``diff = d_fresh - d_kept``,
the estimate of the capture is::

   if the chain has a kept estimate and |diff| <= 2^15:  d = d_kept + floor(diff / 4)
   else:                                                d = d_fresh

and ``d`` becomes the kept estimate. ``diff`` and ``d`` are integers in units of
``2^-16`` samples, and ``2^15`` is half a sample. A chain has no kept estimate
after reset, from a ``CH_CMD.INIT`` of the chain, while its active bank is not
valid (after reset and after an invalidation until the next init's swap), and
a capture whose ``|diff|`` is above half a sample starts again from its fresh
estimate. A change of ``OBS_CDELAY`` moves ``d_fresh`` by whole samples, so it
also starts the estimate again. A restart that arrives while a capture's
estimate is being formed takes effect for that capture. An aborted capture
never reaches the aligner and changes no estimate. The update is made 4
cycles after the fresh estimate, and the interpolation starts from it.

Interpolator
~~~~~~~~~~~~

The observation is interpolated at the estimate ``d`` of the capture. With
``D = floor(d / 2^16)`` and ``mu = floor((d mod 2^16) / 4)``, the fraction in
units of ``2^-14``, the aligned observation is, separately for I and Q::

   y~(n) = sat16((sum over k = 0..7 of h_k * o(n + D + k - 3) + 2^15) >> 16)

The tap ``h_k`` is the Lagrange weight of the node ``k - 3``, a signed 18-bit
value in units of ``2^-16``, formed from the node values
``v_j = mu - (j - 3) * 2^14`` for ``j`` from 0 to 7 other than ``k``. The
first of them in increasing ``j`` is taken as ``p``, and each of the other
six, in increasing ``j``, is multiplied in as
``p = (p * v_j + 2^13) >> 14``. Then ``h_k = (p * W_k + 2^21) >> 22``, with
``W_k`` the weight ``2^24 / prod over j != k of (k - j)`` rounded to nearest:

.. list-table:: Lagrange weights
   :header-rows: 1

   * - k
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - ``W_k``
     - -3,329
     - 23,302
     - -69,905
     - 116,508
     - -116,508
     - 69,905
     - -23,302
     - 3,329

Every product and sum is exact, and the shifts are arithmetic.

Error stream
~~~~~~~~~~~~

The error is formed through an inverse gain ``v = vi + i * vq``, which holds
``1/G`` as two signed 24-bit parts in units of ``2^-17`` (Q6.17) and is taken
from the exact window sums, as the error code is (Error metric code). With
``x(n)`` and ``y~(n)`` the samples from which the sums are taken, the stream
carries ``e(n)`` for every ``n`` of the window in order. ``nbits(a)`` is the
bit length of ``a`` for ``a >= 0`` and of ``-a - 1`` for ``a < 0``,
``rnd(a, t) = floor(a / 2^t + 1/2)``, which is exact for ``t <= 0``, and
``clamp24`` limits to ``-2^23..2^23 - 1``. Every other product and sum is exact, shifts
are arithmetic, and ``rcp`` is formed by a sequential reciprocal::

   if Sxx = 0 or (Syx_re = 0 and Syx_im = 0):  vi = 0,  vq = 0
   else:
       sx  = 47 - floor(log2(Sxx))
       sy  = 47 - max(nbits(Syx_re), nbits(Syx_im))
       mx  = floor(Sxx * 2^sx / 2^24)
       mi  = floor(Syx_re * 2^sy / 2^24)
       mq  = floor(Syx_im * 2^sy / 2^24)
       M   = mi^2 + mq^2
       sm  = 47 - floor(log2(M))
       rcp = floor(2^70 / (M * 2^sm))
       ui  = rnd(mx * mi, 23)
       uq  = rnd(-mx * mq, 23)
       t   = 30 + sx - sy - sm
       vi  = clamp24(rnd(ui * rcp, t))
       vq  = clamp24(rnd(uq * rcp, t))

   ci(n) = (y~_i(n) * vi - y~_q(n) * vq + 2^16) >> 17
   cq(n) = (y~_i(n) * vq + y~_q(n) * vi + 2^16) >> 17
   e(n)  = (sat16(x_i(n) - ci(n)), sat16(x_q(n) - cq(n)))

``mx`` lies in ``2^23..2^24 - 1``, the larger of ``|mi|`` and ``|mq|`` is at
least ``2^22``, ``sm`` is 0 to 3 and ``rcp`` lies in ``2^22..2^23``. With
``Sxx`` or ``Syx`` zero the inverse is zero, so ``e`` equals ``x``.

Error metric code
~~~~~~~~~~~~~~~~~

An error code is a 16-bit unsigned floating value.

.. list-table:: Error code fields
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [15:11]
     - ``x``
     - exponent field, 0 to 31
   * - [10:0]
     - ``f``
     - fraction below an implied leading one

Code ``c`` stands for the value ``(2048 + f) * 2^(x - 43)``. Codes are
therefore ordered like unsigned integers, and they span ``2^-32`` (0x0000) to
``4095/4096`` (0xffff) with 12 significant bits. The value of 0x0000 is
``2^-32``, and the code also stands for every smaller ``E``, 0 included.

The aligner forms the code from the exact window sums, ``Sxx`` and ``Syy``
unsigned and ``Syx = Syx_re + i * Syx_im`` signed. Every product, difference
and shift below is exact integer arithmetic, and ``r`` is formed by a
sequential reciprocal::

   P = Syy * Sxx
   Q = Syx_re^2 + Syx_im^2
   D = P - Q

   if Sxx = 0 or Syy = 0 or (Syx_re = 0 and Syx_im = 0):  code = 0xffff
   else if D = 0:                                          code = 0x0000
   else:
       lp = floor(log2(P))
       ld = floor(log2(D))
       mp = floor(P * 2^(23 - lp))
       md = floor(D * 2^(23 - ld))
       r  = floor(2^47 / mp)
       q  = md * r
       if q >= 2^47:  e = ld - lp,      n = floor(q / 2^36),  g = bit 35 of q
       else:          e = ld - lp - 1,  n = floor(q / 2^35),  g = bit 34 of q
       n = n + g
       if n = 2^12:   n = 2^11,  e = e + 1
       x = e + 32
       if x > 31:       code = 0xffff
       else if x < 0:   code = 0x0000
       else:            code = {x[4:0], n[10:0]}

``mp`` and ``md`` are 24-bit with the top bit set, and ``n`` before the
rounding lies in ``2^11 .. 2^12 - 1``. ``D`` is never negative, because the
sums are exact. For every ``E`` from ``2^-32`` to ``4095/4096`` the value of
the code lies within a relative error of ``2^-12 + 2^-21`` of ``E``.

Guard verdict
~~~~~~~~~~~~~

After a swap, a chain that has a stored metric is on probation. At its next
completed observation, with ``c_new`` the error code of the observation,
``c_stored`` the stored code and ``MARGIN`` and ``FLOOR`` the fields of
``GUARD_MARGIN``, the verdict fails when::

   value(c_new) * 64 > value(max(c_stored, c_floor)) * MARGIN

with ``c_floor = {FLOOR, 11'b0}``. Both sides are exact. A failed verdict
requests a rollback for the next boundary, the solver skips the capture and
the chain is flagged for a recheck. Otherwise ``c_new`` becomes the stored
code, the active bank is judged and the solve goes ahead. A chain that is not
on probation always stores ``c_new``, judges its active bank and goes ahead.
A chain has no stored metric after reset, after the swap that brings in the
build of an init and after its banks are invalidated, and it is not on
probation then, so the first observation of a new set always passes. The
``CH_CMD.INIT`` write alone changes neither, because the set on air stays
until that swap. An init's build that is aborted, dropped by a rollback or
replaced by a later build is never brought in, so the chain keeps its stored
metric.

``MARGIN`` is a ratio of error metrics at every level of ``E``. It has to
cover the change of ``E`` between two observations of a converged chain and
twice the relative error of the code. With the plant of the verification plan
(Plant models) the gain drift moves ``E`` by a factor of at most 1.17 between
two observations of a chain at 64 chains. A ``MARGIN`` of 0 fails every
verdict.

``FLOOR`` sets the least stored value that the comparison uses,
``2^(FLOOR - 32)``. It changes only the comparison and never the stored code.
A receiver that returns the actuator output exactly leaves in ``E`` only the
error of the delay estimate and of the interpolation, far below that of a
real receiver, and ``D = 0`` gives the stored code 0x0000. Every later ``E``
through a real receiver would fail against such a stored code without a
floor. ``FLOOR`` 0 gives ``c_floor`` 0x0000, which is the least code, so the
verdict is then the comparison with ``c_stored`` alone.

Every judge and every rollback request carries the bank generation that it
was decided on. For a verdict that is the generation of the capture. For a
rollback requested by a mute, an overrange fault or a renewal on probation it
is the chain's generation when the event is seen, and for
``CH_CMD.ROLLBACK`` it is the chain's generation in the cycle the write
completes. A request whose generation is no longer the chain's generation
when it reaches the banks is dropped and sets ``CH_STATUS.STALE``, so a
verdict never judges or rolls back a bank other than the one it was decided
on. A capture whose bank generation is no longer the
chain's generation when the verdict or the solve is made is discarded.

Solver
~~~~~~

The solver accumulates the 820 distinct Gram entries and 40 cross-correlation
entries of the 40 basis columns against ``e`` over the window, factors the
Gram matrix twice (without regularization for the rank test, then with the
Tikhonov term ``maxdiag * 2^-SOLVE_CTRL.TIKH``) and solves for ``dw``. Columns
of a neighbor that was not live for the capture are left out: unit pivot, zero
right-hand side, coefficient unchanged, not part of the rank test. The new set
is ``w = w_active + mu * dw``. Every coefficient set carries an update count:
0 for the identity set of an init, 7 for an image load, and for an update one
more than the count of the active set it was computed from, saturating at 7.
A rollback brings back the last-good set with its own count. An update
computed from an active set whose count is below ``SOLVE_CTRL.ACQ`` (default
2) takes a full step, ``mu = 1``, and a later one takes ``mu`` from
``SOLVE_CTRL.MU``. With the defaults the first two updates after an init are
full least-squares steps (acquisition) and later ones are damped (tracking).
The update is withheld, with the reason in ``CH_STATUS.RESULT``, when:

* the mean ``|x|^2`` over the window is below ``SOLVE_MIN_DRIVE`` (low drive),
* the pivot ``d_j`` of a column ``j`` in the unregularized factorization (the
  diagonal of the Schur complement before the square root) is below
  ``G_jj * 2^-SOLVE_CTRL.PIVOT``, where ``G_jj`` is the Gram diagonal of that
  column (rank),
* a coefficient of the new set has ``|I|`` or ``|Q|`` above
  ``SOLVE_COEF_BOUND`` (bound).

The solver's ``dw`` agrees to within ``2^-8`` of ``max |dw|`` with a
double-precision solution of the regularized system whose Gram and
cross-correlation entries are summed over the window from the basis values
(Coefficients and LUT build) and the integer samples ``e(n)`` of the stream
(Error stream). Note that this solution takes ``e`` with the rounding of the
inverse gain and of its product, and not ``x - y~ / G`` in real arithmetic.

Temperature interpolation
-------------------------

A chain that does not adapt can follow the temperature of its PA from a table
of coefficient sets learned or loaded at fixed temperatures. For every chain
the block keeps its last temperature reading and a table of 8 points, each a
coefficient set of the format of the coefficient store with a valid bit.
Whenever such a chain's temperature has moved far enough from the temperature
of its active set, the block computes the set for the new temperature from the
table, builds it into the shadow bank and swaps it in at a boundary, without
software.

Temperature readings
~~~~~~~~~~~~~~~~~~~~

A reading arrives on ``s_temp_valid``, ``s_temp_chain`` and ``s_temp_value``
(signed, 1/8 degree C per LSB). A reading in cycle ``t`` replaces the chain's
temperature ``T`` and is used by every rule below from cycle ``t + 2``. A
reading is ignored when ``rst_n`` is low in cycle ``t``, when its chain is at
or above ``NUM_CHAINS``, or when its value is ``0x800``, which the block
uses to mean "no temperature". A chain has no temperature after reset and
until its first reading, and such a chain never steps.

Grid and table
~~~~~~~~~~~~~~

The 8 points of every chain lie on one grid::

   T_k = TEMP_BASE + (k << TEMP_STEP)        k = 0..7

with ``TEMP_BASE`` and ``TEMP_STEP`` from ``TEMP_GRID``. The grid values are
computed in 13-bit signed arithmetic and do not wrap. A point holds 40
complex coefficients in Q8.24 and a valid bit. Its temperature is always the
grid's, whatever set was written into it. After reset every valid bit is
clear.

Valid bits are cleared as follows:

* the strobe that applies a commit changing ``TEMP_BASE`` or ``TEMP_STEP``
  clears every point of every chain, at the latest two cycles after the
  active copy changes,
* the invalidation of a chain's banks by a commit that changes its
  ``ENV_SHIFT`` or neighbor offsets (LUT banks) clears every point of that
  chain, at the latest two cycles after the active copy changes,
* a point's valid bit is clear from the first word of a point write or
  ``SAVE`` copy into it until its last word, and is then set, unless a clear
  above fell within the write, in which case the point stays invalid.

A commit that writes the grid values already active clears nothing.

Set for a temperature
~~~~~~~~~~~~~~~~~~~~~

For a temperature ``T`` and the valid points of a chain, ``lo`` is the
largest valid ``k`` with ``T_k <= T`` and ``hi`` the smallest valid ``k``
with ``T_k >= T``. The table set ``c(T)`` is, for every coefficient and
separately for I and Q, with ``p_k`` the value in point ``k``:

.. list-table::
   :header-rows: 1

   * - Valid points around T
     - c(T)
   * - ``lo`` and ``hi`` exist, ``lo = hi``
     - ``p_lo``
   * - ``lo`` and ``hi`` exist, ``lo < hi``
     - interpolated, below
   * - only ``lo`` exists
     - ``p_lo``
   * - only ``hi`` exists
     - ``p_hi``
   * - no valid point
     - none

There is no extrapolation. The interpolation uses ``n = hi - lo`` (1 to 7)
and the distance ``d = T - T_lo``, which lies in ``1 .. n * 2^TEMP_STEP - 1``::

   f = min((d * R[n]) >> TEMP_STEP, 65536)
   c = sat32(p_lo + ((f * (p_hi - p_lo) + 2^15) >> 16))

with ``R[1..7] = 65536, 32768, 21845, 16384, 13107, 10923, 9362``
(``R[n] = round(65536 / n)``). ``f`` is unsigned Q1.16, ``p_hi - p_lo`` is
33-bit signed, the product is exact and the shift is arithmetic.
``sat32`` limits to the signed 32-bit range.

Steps
~~~~~

A step computes a new set ``w`` for the chain's temperature ``T``. With
``w_a`` the active set and ``T_set`` the temperature it carries, every
coefficient is, separately for I and Q:

* absolute, when the active bank is invalid or the active set carries no
  temperature: ``w = c(T)``,
* delta, otherwise: ``w = sat32(w_a + c(T) - c(T_set))``, with the sum
  computed exactly before the saturation.

Both table sets use the grid, the valid points and the values at the start of
the step's table reads, which no point write overlaps. The step
fails the bound check when a coefficient of ``w`` has ``|I|`` or ``|Q|``
above ``SOLVE_COEF_BOUND``. A failed step builds nothing and leaves the
shadow empty. Otherwise ``w`` is written into the coefficient set of the
shadow bank and built like an image. The set carries ``T`` and keeps the
update count of the active set, or 0 when the active bank is invalid, so a
chain whose adaptation is turned on later still acquires with full steps.

Every coefficient set carries a temperature or none:

.. list-table::
   :header-rows: 1

   * - Set
     - Temperature carried
   * - identity set of ``CH_CMD.INIT``
     - none
   * - image load
     - ``T`` when the builder takes the image's last coefficient, none if
       the chain has no temperature then
   * - adaptive update
     - ``T`` in the cycle the capture it was solved from started, none if
       the chain had no temperature then
   * - step
     - the ``T`` it was computed for
   * - set brought back by a rollback
     - its own

``CH_TEMP.T_SET`` shows the temperature of the active set, and ``0x800``
when it carries none or the active bank is invalid.

When a step runs
~~~~~~~~~~~~~~~~

A chain is eligible for a step when, in the active copies, ``CH_CTRL.TEMP_EN``
is high and ``CH_CTRL.ADAPT_EN`` is low, and the chain

* has a temperature,
* has at least one valid point,
* is not held (below), muted or faulted,
* and its active bank is invalid, its active set carries no temperature, or
  ``|T - T_set| >= TEMP_HYST``.

An eligible chain with no step job in the builder is due (``CH_TSTAT.DUE``).
The block hands one step at a time to the builder. It picks among the due
chains in round-robin order from the chain after the last one picked, and
hands the pick over when no job of that chain is queued, building or ready
in the builder, no image or table load for that chain is in transfer (from
the ``DMA_CMD`` write to the end of its point or set write), and no rollback
of that chain is pending. The next step is handed over only after the
previous one has been dropped, failed or written its set.

A step job waits in the builder's order with image loads, inits and updates
and carries the chain's bank generation of the cycle it was handed over.
When the builder starts it, the step is

* dropped as stale when the chain's bank generation is no longer that
  generation,
* dropped when the chain is no longer eligible, or a rollback of it is
  pending,
* otherwise started: it takes ``T`` held in that cycle, reads the active
  set, ``T_set`` and the table points, computes ``w`` and writes it into the
  shadow's set, and the build follows.

The compute phase of a step ends at most 530 cycles after the builder
starts it. This
bound covers the wait for the table port and for a ``SAVE`` copy's read of
the coefficient store. With both free, it takes about 180 cycles.

``CH_CMD.INIT`` and an image load for a chain drop a step of it that has not
started, in the cycle in which they join the builder's order (DMA). A commit that sets ``ADAPT_EN`` or clears
``TEMP_EN`` drops a step of the chain that has not started. A step that has
started goes on, and the scheduler does not pick the chain while its step is
computing, building or ready, so an adapting chain waits at most one build and one slot
for its first pick. A rollback aborts a started step like any build once its
compute phase has ended, and a bank generation change while it builds drops
it as stale.

A step swaps in at a boundary like an image load, with the rules of LUT
banks. A chain that does not adapt is never observed, so a step's set is not
judged. The guard still mutes on power, clip and saturation limits, and a
mute on probation requests the rollback.

Hold
~~~~

A chain's steps are held when a step fails its bound check, or when a
rollback, of any cause, removes an active set that a step built. The hold
keeps the temperature of that step (``CH_TSTAT.HOLD_T``), sets
``CH_TSTAT.HOLD`` and the sticky ``CH_TSTAT.HELD``, and raises
``IRQ_STATUS.TEMP_HOLD``. The hold ends when ``|T - HOLD_T| >= TEMP_HYST``
or on ``CH_CMD.TEMP_CLEAR``, which also clears ``HELD``.

Writing and reading the table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A table load (``DMA_CMD`` kind 4) reads one point in the image format and
writes it into the named point only after every beat has arrived with OKAY.
An error response leaves the point and its valid bit unchanged. A table
export (kind 5) writes the 8 points of one chain and their valid bits (DMA).

``CH_CMD.SAVE`` copies the chain's active set into point ``CH_CMD.POINT``.
The write is refused with ``PSLVERR`` when the active bank is not valid or
not judged, or when another ``SAVE`` has not finished. The copy reads the
set that is active when it starts. It ends within 4,000 cycles of the write.

The table has one port. Point writes of table loads, ``SAVE`` copies, export
reads of one point and the reads of one step are operations that run to
their end once started. When the port is free, the waiting operation that
comes first in the cyclic order table load, ``SAVE``, export, step, counted
from the kind after the last one served, starts. A request therefore waits
for at most one operation of each other kind, and no longer than 300 cycles.

Outcome where requests meet
---------------------------

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
   * - ``COMMIT`` write completing in the strobe cycle
     - applied at the following strobe
   * - second ``COMMIT`` write while pending
     - refused with ``PSLVERR``, the pending commit is unchanged
   * - shadow or pulse-table write while pending
     - refused with ``PSLVERR``, the register is unchanged
   * - ``COMMIT`` write while ``PULSE_STALE`` is set
     - held with ``PREADY`` low until ``PULSE_STALE`` reads 0, then served
       as usual (Pulse synthesis and commit hold)
   * - carrier, pulse-table or ``CFR_SHAPE`` write during a synthesis,
       leaving ``EN`` set
     - the synthesis starts over, ``PULSE_STALE`` stays set and reads 0
       from 273 cycles after this write
   * - ``CFR_SHAPE`` write clearing ``EN`` during a synthesis
     - the synthesis is abandoned and ``PULSE_STALE`` reads 0 from the next
       cycle
   * - shadow ready when a rollback of the chain is accepted
     - the ready shadow is dropped at the acceptance, so the boundary applies
       the rollback and no swap. A result of an init, image load or update
       shows ``CH_STATUS.RESULT`` 7 (superseded) from cycle
       ``r + 6 + NUM_CHAINS`` at the latest, ``r`` being the cycle in which
       the request is raised (LUT banks). The chain of an update leaves
       flight as when the rollback is accepted during the build, and
       ``CH_STATUS.IN_FLIGHT`` is clear from cycle ``r + 8 + NUM_CHAINS`` at
       the latest. A chain that is eligible then can be picked again at once
       and then shows ``IN_FLIGHT`` set again
   * - rollback accepted while the builder writes that chain's shadow
     - the build stops in that cycle and the shadow is empty. An init, image
       load or update shows ``CH_STATUS.RESULT`` 7 (superseded)
   * - image load and adaptive update for one chain
     - the builder serves both in arrival order and the later build replaces
       the earlier if both finish before the same boundary
   * - capture export and the scheduler wanting the buffer
     - the export holds the buffer, the next capture of that input starts
       after the export ends
   * - software rollback and guard rollback for one chain in one cycle
     - one rollback is requested. It carries the generation of the capture
       if a failed verdict is among its causes, and otherwise the chain's
       generation in the cycle in which the guard decides it
   * - judge or rollback request reaching the banks in the cycle of a
       boundary read that swaps or rolls back, or of an invalidation
     - taken as arriving after that event, so a request decided on the old
       generation is dropped
   * - ``CH_CMD.INIT`` written with the builder idle near a commit that
       invalidates the chain's banks, applied by a strobe in cycle ``t``
     - the banks are invalidated in cycle ``t + 2`` and take the init's start
       in cycle ``w + 5`` (LUT banks). An init written in cycle ``t - 3`` or
       later, including one written in the commit's boundary read window, is
       built and swapped in at a later boundary. One written in cycle
       ``t - 4`` or earlier is aborted, and ``CH_STATUS.RESULT`` shows 7 from
       cycle ``t + 66`` at the latest
   * - ``CH_CMD.INIT`` while the chain's shadow is building
     - the init is queued. Its build replaces the result, which counts as
       superseded, only if that result is still ready when the init starts.
       A result swapped in before then is not replaced
   * - two chain commands in one ``CH_CMD`` write
     - served in the order init, rollback, force, clear fault, save, temp
       clear
   * - ``CH_CMD.CLEAR_FAULT`` while a rollback request of the chain waits for
       its answer, the request not being one made by a mute on probation
       (Guard)
     - the sticky bits of ``CH_STATUS`` are cleared once the request is
       accepted, refused or dropped, so its refusal or stale drop is cleared
       with them. For a write that completes in cycle ``w`` they are clear
       from cycle ``w + 6``, and the mute is dropped in cycle ``w + 2`` as
       usual
   * - rollback of a chain while a step of it waits in the builder
     - the step is dropped at its start (result 3 or 4); no hold
   * - rollback accepted while a step of the chain builds or is ready
     - the build is aborted in that cycle, result 5; no hold
   * - rollback accepted while a started step computes its set
     - the step ends without a build when its set is written, result 5; no
       hold. ``STEP_STARTED`` falls and ``STEP_RESULT`` shows 5 by the end of
       the compute phase (When a step runs)
   * - every point of the chain cleared after a step started and before its
       first table read
     - the step finds no valid point and ends without a build, result 4
   * - rollback that removes an active set built by a step, any cause
     - the chain is held with the temperature of that step
   * - ``CH_CMD.INIT`` or an image load accepted by the builder while a step
       of the chain waits
     - the step is dropped (result 4) and the init or image is served
   * - ``CH_CMD.INIT`` or an image load while a step of the chain is started
     - the init or image is queued, and its build replaces the step's result
       if that is still ready (``CH_STATUS.RESULT`` 7, ``STEP_RESULT`` stays 1)
   * - image or table load for a chain in transfer when a step of it is due
     - the step is not handed over until the load has written its set or
       point, or ended with an error
   * - table load or ``SAVE`` of a point that a step reads
     - the port serves them one after the other, so the step reads the
       whole old or the whole new point; a step uses the valid bits and
       values at the start of its own reads
   * - ``SAVE`` of a chain while a step of it builds
     - the copy takes the set that is active when the copy starts
   * - mute of a chain with a step waiting or started
     - a waiting step is dropped at its start (result 4); a started step
       goes on unless the mute requests a rollback, which aborts it
   * - invalidation of a chain's banks while a step of it waits or builds
     - the step is dropped as stale (result 3), and the chain's points are
       cleared
   * - commit changing ``TEMP_BASE`` or ``TEMP_STEP`` while a step waits or
       builds
     - every point is cleared; a waiting step is dropped at its start
       (result 4), and a step whose reads have begun completes with the
       grid, the valid points and the values of the start of its reads
   * - commit setting ``ADAPT_EN`` while a step of the chain is started
     - the step goes on, and the chain is not picked until the step's set is
       swapped in or the step ends without a swap
   * - temperature reading in the cycle the builder starts a step, or in the
       cycle before
     - the step uses the temperature held before the reading; if the reading
       moves ``T`` by ``TEMP_HYST`` or more from the step's temperature, the
       chain is due again after the swap
   * - point write or ``SAVE`` copy when a clear of that point falls within
       it
     - the point stays invalid
   * - ``CH_CMD.INIT`` and ``ROLLBACK`` in one write with no build of the
       chain in progress
     - the rollback is served after the init. If it is accepted, an init
       whose build would start before the rollback has taken effect is
       dropped, with ``CH_STATUS.RESULT`` superseded, and an init that waits
       behind builds of other chains until after that boundary is built as
       usual. If it is refused, the init is built
   * - ``CH_CMD.INIT`` whose build would start while a rollback of the chain
       is pending
     - the init is dropped without a build and ``CH_STATUS.RESULT`` shows
       superseded. The chain keeps its stored metric
   * - image load whose build would start while a rollback of the chain is
       pending
     - the image is dropped without a build and ``CH_STATUS.RESULT`` shows
       superseded. The builder still takes its 40 coefficients, so the DMA
       command ends without an error (``IRQ_STATUS.DMA_DONE``, counted in
       ``DMA_STATUS``), and no coefficient set changes
   * - adaptive update whose build would start while a rollback of the chain
       is pending
     - the update is dropped without a build, ``CH_STATUS.RESULT`` shows
       superseded and the chain leaves flight. An update that waits until
       after that boundary is dropped at its start as a stale capture
       (result 5)
   * - ``CH_CMD.ROLLBACK`` accepted while the chain's shadow builds an
       adaptive update
     - ``CH_STATUS.RESULT`` shows superseded from cycle ``w + 64`` at the
       latest, ``w`` being the cycle in which the write completes
   * - rollback requested by a mute on probation and refused
     - ``CH_STATUS.RB_REFUSED`` is set, probation stays ended, and the chain
       stays muted until a ``CH_CMD.CLEAR_FAULT`` that the guard serves
       (Guard)
   * - strobe in cycle ``t`` over a limit of a chain on probation whose
       check falls in the cycle of a swap of the chain, that is, a swap at
       the boundary of a strobe in cycle ``t - 119``, whose ``BANK_GEN``
       changes in cycle ``t + 3``
     - the rollback is requested with the new generation, so an accepted
       rollback removes the set just swapped in. Probation ends with the
       request, also when that swap would start it
   * - ``CH_CMD.CLEAR_FAULT`` write completing in cycle ``w`` near a strobe
       in cycle ``t`` whose counts are above a limit of a chain on probation
     - The counts are checked in cycle ``t + 3`` and the rollback is
       requested in cycle ``t + 4``. A write with ``w <= t + 1``, one that
       completes in the strobe cycle included, is served before the check. It clears the sticky bits of ``CH_STATUS``,
       ``CH_STATUS.FAULTED`` and the overrange count and drops a mute in
       cycle ``w + 2``, and the strobe then mutes the chain in cycle
       ``t + 4``. A write with ``w >= t + 2`` counts as written after the
       request. The guard and the scheduler both ignore it, and the mute,
       ``FAULTED``, the sticky bits and the overrange count stay as they
       were. The answer of the banks shows from cycle ``t + 6``. After
       a refusal or a stale drop, with no other rollback of the chain
       pending, a write with ``w >= t + 6`` is served as usual
   * - capture that is stale and below ``SOLVE_MIN_DRIVE``
     - ``CH_STATUS.RESULT`` is stale capture
   * - capture waiting for its input's buffer after the chain of the
       previous capture of that input has left flight
     - the buffer is free within 3,900 cycles of the cycle in which that
       chain left flight, unless a capture export holds it
   * - captures of the two inputs ending in the same cycle
     - both are judged at once, and the solver takes the capture of input 0
       first and that of input 1 once the first has been accumulated or
       discarded
   * - invalidation of a chain whose active bank is judged
     - ``CH_STATUS.JUDGED`` stays set. It has no effect while the active bank
       is invalid, and the swap that brings in the next build clears it

Guard
-----

For every chain the guard keeps per slot the output power
``sum ((y_i^2 + y_q^2) >> 16)``, the clip count and the saturation count, and
compares them at each strobe with ``GUARD_PWR_LIMIT``, ``GUARD_CLIP_LIMIT`` and
``GUARD_SAT_LIMIT``. ``GUARD_CLIP_LIMIT`` and ``GUARD_SAT_LIMIT`` decide the
strobe in cycle ``t`` with the value of the last write that completes in cycle
``t + 1`` or earlier, and ``GUARD_PWR_LIMIT`` with that of the last write that
completes in cycle ``t + 2`` or earlier. A later write applies from the next
strobe. Allocator overflows are counted in ``CH_OVF`` and have no limit.

The counts compared at the strobe in cycle ``t`` are those of the samples that
entered ``s_tx_data`` in cycles ``t' - 95`` to ``t - 96``, where ``t'`` is the
cycle of the previous strobe. These are the samples that leave ``m_tx_data`` in
cycles ``t' + 1`` to ``t``, so the sample leaving in the strobe cycle is the
last one of the slot. Every sample is counted, including one that is gated at
the output, and ``y`` is the actuator output ahead of the gating. The clip and
saturation counts of a slot saturate at ``2^17 - 1``, so even a limit of
``0xffff`` is exceeded by a slot with more events. The power saturates at
``2^32 - 1``.

A count above its limit at the strobe in cycle ``t`` mutes the chain in cycle
``t + 4`` and sets ``CH_STATUS.MUTED``, and ``IRQ_STATUS.FAULT`` is set in
cycle ``t + 6``. The counts are checked in cycle ``t + 3``, and the check mutes
only a chain that is not muted then. A strobe over a limit sets
``IRQ_STATUS.FAULT`` only when its check mutes the chain, so one that finds the
chain muted already does not set it again after a W1C. The chain's
``m_tx_data`` is zero from cycle ``t + 5`` (Output gating). Its samples leave
the crosstalk inputs of its neighbors where they cross between chains, eight
cycles ahead of the output, so they are zero there from the sample whose own
output would leave in cycle ``t + 13``.

``CH_CMD.CLEAR_FAULT`` ends the mute in the same way. If the write completes
(``PREADY`` high) in cycle ``w``, the mute is dropped in cycle ``w + 2``. The
chain's samples leave ``m_tx_data`` again from cycle ``w + 3``, and its
neighbors take them again from the sample whose own output leaves in cycle
``w + 11``. The next strobe whose counts are above a limit mutes the chain
again. Near a strobe in cycle ``t`` over a limit of a muted chain that is not
on probation, a write with ``w <= t + 1`` is served before the check, so the
mute is dropped in cycle ``w + 2`` and the chain is muted again in cycle
``t + 4``. A write with ``w >= t + 2`` drops the mute in cycle ``w + 2``, and
the strobe neither mutes the chain nor sets ``IRQ_STATUS.FAULT``, because the
check found it muted.

If the chain is on probation at a strobe whose counts are above a limit, its
rollback is requested, also when the chain is muted already, as it is when a
set was swapped in during the mute. The request ends
probation at once, so ``CH_STATUS.PROBATION`` is clear from cycle ``t + 4``
on, whether the rollback is then accepted, refused or dropped as stale. A
later strobe over a limit requests no further rollback unless a swap has put
the chain on probation again. A ``CH_CMD.CLEAR_FAULT`` written after the
request is ignored until a rollback of the chain has taken effect, the
request has been refused or dropped as stale with no other rollback of the
chain pending, or the chain's banks have been invalidated (Outcome where requests meet gives
the cycles). An ignored write leaves the mute, ``CH_STATUS.FAULTED``, the
sticky bits and the chain's overrange count as they were.
``CH_CMD.ROLLBACK`` requests a rollback through the same path.

Registers
---------

Registers are 32 bits wide. Reads of unmapped addresses return zero with
``PSLVERR``, writes to unmapped or read-only addresses are refused with
``PSLVERR``. Writes honor ``PSTRB`` per byte. Global registers answer with no
wait state. Chain status registers answer within 8 cycles. Counters saturate
at their maximum and are cleared by a write of any value.

Access types: RW read/write, RO read-only, WO write-only (reads return zero),
SH shadow read/write (reads return the shadow copy), W1C write one to clear.

Global registers
~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ``ID``
     - RO
     - 0x47440001
     - identification
   * - 0x004
     - ``CONFIG``
     - RO
     - build
     - [7:0] NUM_CHAINS, [9:8] NUM_OBS
   * - 0x008
     - ``COMMIT``
     - RW
     - 0
     - [15:0] GEN requested; a write requests a commit
   * - 0x00C
     - ``COMMIT_STATUS``
     - RO
     - 0
     - [15:0] ACTIVE_GEN, [16] PENDING, [17] PULSE_STALE
   * - 0x010
     - ``CFR_THR1``
     - SH
     - 0x7fff
     - [15:0] stage 1 threshold T, unsigned Q1.15 (0 to 0xffff)
   * - 0x014
     - ``CFR_THR2``
     - SH
     - 0x7fff
     - [15:0] stage 2 threshold T, unsigned Q1.15
   * - 0x018
     - ``CFR_WIN``
     - SH
     - 0x5
     - [1:0] stage 1 window, [3:2] stage 2 window; 0 for 1, 1 for 3, 2 for
       5; a write of 3 to either field is refused
   * - 0x01C
     - ``CLIP_LEVEL``
     - SH
     - 0x7fff
     - [15:0] clip level C, unsigned Q1.15
   * - 0x020
     - ``OBS_CTRL``
     - RW
     - 0x00041000
     - [0] ENABLE, [12:8] SHARE (0 is taken as 1), [19:16] OVR_LIMIT
   * - 0x024
     - ``OBS_SETTLE``
     - RW
     - 1024
     - [15:0] settle cycles
   * - 0x028
     - ``OBS_CDELAY``
     - RW
     - 0
     - [7:0] observation capture delay in cycles
   * - 0x030
     - ``SOLVE_CTRL``
     - RW
     - 0x02181001
     - [1:0] MU (1 for 1/2, 2 for 1/4, 3 for 1/8; 0 refused), [12:8] TIKH,
       [20:16] PIVOT, [26:24] ACQ
   * - 0x034
     - ``SOLVE_MIN_DRIVE``
     - RW
     - 0x00100000
     - minimum mean ``|x|^2``
   * - 0x038
     - ``SOLVE_COEF_BOUND``
     - RW
     - 0x08000000
     - coefficient bound, Q8.24
   * - 0x040
     - ``GUARD_MARGIN``
     - RW
     - 0x60
     - [7:0] MARGIN, unsigned Q2.6; [12:8] FLOOR, exponent field of the
       floor code (Guard verdict); [15:13] read 0
   * - 0x044
     - ``GUARD_PWR_LIMIT``
     - RW
     - 0xffffffff
     - per-slot power limit
   * - 0x048
     - ``GUARD_SAT_LIMIT``
     - RW
     - 0xffff
     - [15:0] per-slot saturation limit
   * - 0x04C
     - ``GUARD_CLIP_LIMIT``
     - RW
     - 0xffff
     - [15:0] per-slot clip limit
   * - 0x050
     - ``TEMP_GRID``
     - SH
     - 0x00070ec0
     - [11:0] TEMP_BASE, signed, 1/8 degree C; [19:16] TEMP_STEP, the grid
       step is ``2^TEMP_STEP`` LSB; a write of TEMP_STEP above 8 is refused
   * - 0x054
     - ``TEMP_HYST``
     - SH
     - 0x10
     - [11:0] TEMP_HYST, unsigned, 1/8 degree C; 0 is taken as 1
   * - 0x058
     - ``CFR_SHAPE``
     - SH
     - 0
     - [0] EN, noise-shaped pulses (Noise-shaped pulse)
   * - 0x060
     - ``DMA_ADDR``
     - RW
     - 0
     - [31:4] byte address of the next command; [3:0] read as zero
   * - 0x064
     - ``DMA_LEN``
     - RW
     - 0
     - [23:4] length in bytes of the next command
   * - 0x068
     - ``DMA_CMD``
     - WO
     - 
     - [2:0] KIND (1 image load, 2 capture export, 3 metrics export, 4
       table load, 5 table export), [13:8] CHAIN for an image or a table
       command, [8] input for a capture, [18:16] POINT for a table load; a
       write queues the command with ``DMA_ADDR`` and ``DMA_LEN``, refused
       when four commands wait behind the one being served or KIND is 0, 6
       or 7
   * - 0x06C
     - ``DMA_STATUS``
     - RO
     - 0
     - [2:0] queue level, the commands waiting behind the one being
       served (0 to 4), [8] BUSY, [16] ERROR of the last command,
       [31:24] completed commands, held at 255 once reached until a reset
   * - 0x070
     - ``IRQ_STATUS``
     - W1C
     - 0
     - [0] FAULT, [1] DMA_DONE, [2] DMA_ERROR, [3] ROLLBACK, [4] COMMIT,
       [5] SWAP, [6] WITHHELD, [7] RENEWED, [8] TEMP_HOLD
   * - 0x074
     - ``IRQ_ENABLE``
     - RW
     - 0
     - same bits
   * - 0x078
     - ``IRQ_RAW``
     - RO
     - 0
     - the events of the current cycle, same bits
   * - 0x0A0 + 0x10k
     - ``CAR_CTRL[k]``
     - SH
     - 0
     - carrier k = 0..3: [0] ENABLE, [4] PROTO (0 selects ``PULSE1`` as
       prototype, 1 selects ``PULSE2``)
   * - 0x0A4 + 0x10k
     - ``CAR_FREQ[k]``
     - SH
     - 0
     - [23:0] frequency offset, signed, in cycles per sample times 2^24
   * - 0x0A8 + 0x10k
     - ``CAR_WEIGHT[k]``
     - SH
     - 0x80008000
     - [15:0] stage 1 weight, [31:16] stage 2 weight, unsigned Q1.15
       (0x8000 is 1.0)
   * - 0x080
     - ``FAULT_LO``
     - RO
     - 0
     - muted or faulted chains 0..31
   * - 0x084
     - ``FAULT_HI``
     - RO
     - 0
     - muted or faulted chains 32..63
   * - 0x400 + 4k
     - ``PULSE1[k]``
     - SH
     - 0
     - [15:0] stage 1 pulse ``H[k]``, k = 0..32, signed Q1.15
   * - 0x500 + 4k
     - ``PULSE2[k]``
     - SH
     - 0
     - [15:0] stage 2 pulse ``H[k]``
   * - 0x600 + 4k
     - ``CPULSE1[k]``
     - RO
     - 0
     - [15:0] real and [31:16] imaginary part of the stage 1 tap ``h_1(k)``
       of the shadow complex table, k = 0..32
   * - 0x700 + 4k
     - ``CPULSE2[k]``
     - RO
     - 0
     - the same for stage 2

Chain registers
~~~~~~~~~~~~~~~

Chain ``c`` has its block at ``0x1000 + 0x40 * c``.

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ``CH_CTRL``
     - SH
     - 0x1
     - [0] ENABLE, [1] CFR_EN, [2] DPD_EN, [3] ADAPT_EN, [4] TEMP_EN
   * - 0x04
     - ``CH_ENV``
     - SH
     - 0x001f0100
     - [2:0] ENV_SHIFT, [12:8] NBR_A, [20:16] NBR_B (signed offsets -8..+8)
   * - 0x08
     - ``CH_CMD``
     - WO
     - 
     - [0] INIT, [1] ROLLBACK, [2] FORCE, [3] CLEAR_FAULT, [4] SAVE,
       [5] TEMP_CLEAR, [10:8] POINT for SAVE
   * - 0x0C
     - ``CH_STATUS``
     - RO
     - 0x00024000
     - [0] DPD_LIVE, [1] MUTED, [2] FAULTED, [3] PROBATION, [4] IN_FLIGHT,
       [5] RB_PENDING, [7:6] SHADOW (0 empty, 1 building, 2 ready),
       [8] ACTIVE_VALID, [9] SHADOW_VALID, [10] LG_VALID, [11] JUDGED,
       [13:12] ACTIVE, [15:14] SHADOW_BANK, [17:16] LG_BANK,
       [18] RB_REFUSED, [19] STALE, [22:20] RESULT, [23] RENEWED,
       [31:24] BANK_GEN; bits 18, 19 and 23 are sticky and cleared by
       ``CH_CMD.CLEAR_FAULT``
   * - 0x10
     - ``CH_ERR``
     - RO
     - 0
     - [15:0] stored E, [31:16] last E, each an error code (Error metric
       code)
   * - 0x14
     - ``CH_CLIP``
     - RO/clear
     - 0
     - clip hits
   * - 0x18
     - ``CH_SAT``
     - RO/clear
     - 0
     - actuator saturations
   * - 0x1C
     - ``CH_OVF``
     - RO/clear
     - 0
     - allocator overflows of both stages
   * - 0x20
     - ``CH_POWER``
     - RO
     - 0
     - output power of the last slot
   * - 0x24
     - ``CH_UPDATES``
     - RO/clear
     - 0
     - [15:0] swaps, [31:16] rollbacks
   * - 0x28
     - ``CH_OBS``
     - RO/clear
     - 0
     - [15:0] completed observations, [31:16] aborts
   * - 0x2C
     - ``CH_TEMP``
     - RO
     - 0x00800800
     - [11:0] T, [23:12] T_SET, [31:24] POINT_VALID (bit k for point k);
       T and T_SET read ``0x800`` for none
   * - 0x30
     - ``CH_TSTAT``
     - RO
     - 0
     - [0] DUE, [1] STEP_QUEUED, [2] STEP_STARTED (computing, building or ready),
       [3] HOLD, [4] HELD, [7:5] STEP_RESULT, [19:8] HOLD_T; HELD is sticky
       and cleared by ``CH_CMD.TEMP_CLEAR``
   * - 0x34
     - ``CH_CANCEL1``
     - RO
     - 0
     - stage 1 cancellation energy of the last completed slot
   * - 0x38
     - ``CH_CANCEL2``
     - RO
     - 0
     - stage 2 cancellation energy of the last completed slot

``CH_ENV`` writes are refused unless the chain's ``DPD_EN`` is low in both the
shadow and the active copy, every offset is in -8..+8 and not 0, and the two
offsets resolve (modulo NUM_CHAINS) to two distinct chains other than the
chain itself. The reset offsets are +1 and -1.

``CH_CMD.INIT`` queues the identity set for the chain's shadow bank. The
builder's queue of inits holds four, of any chains, and an init leaves it when
the builder starts it. An ``INIT`` written while four inits wait is refused
with ``PSLVERR`` and queues nothing.

Result codes (``CH_STATUS.RESULT``): 0 none, 1 updated, 2 low drive, 3 rank,
4 bound, 5 stale capture, 6 skipped by the guard, 7 superseded.

Step results (``CH_TSTAT.STEP_RESULT``), for the last step of the chain: 0
none, 1 written and built, 2 failed the bound check, 3 dropped as stale, 4
dropped (INIT, image load, no longer eligible, or a commit of ``ADAPT_EN``
or ``TEMP_EN``), 5 aborted by a rollback. ``CH_STATUS.RESULT`` shows only
results of the loop, except for a ready step replaced by a later build (LUT
banks), and a step's swap counts in ``CH_UPDATES`` like any
swap.

DMA
---

Commands are served in order. A ``DMA_CMD`` write that completes in cycle
``w`` shows in the queue level of ``DMA_STATUS`` from cycle ``w + 2`` at the
latest, and the command leaves the level when it is served.

An image load reads 320 bytes from
``DMA_ADDR`` (40 coefficients, each a 64-bit word with I in the low half,
column 0 first) in INCR bursts of at most 16 beats that never cross a 4 KiB
boundary, with up to 4 bursts outstanding. When every beat has arrived with
OKAY the set is handed to the builder like an update. It joins the builder's
order in cycle ``c + 4``, ``c`` being the cycle of the last read beat (the R
handshake with RLAST of the last burst), and no other request delays this
cycle. The builder serves its jobs in the order in which they join it. Of
jobs that join in one cycle, an update goes ahead of the image and an init
or a step goes behind it. An init whose ``CH_CMD`` write completes in cycle
``w`` joins in cycle ``w + 1``, so the init is served first when ``w`` is
``c + 2`` or earlier and the image is served first when ``w`` is ``c + 3`` or
later. With the builder idle and no job waiting in its order, the banks take
the start of the image's build in cycle ``c + 8``, or in cycle ``c + 9`` when
``c + 8`` is the chain's boundary read (LUT banks). The command ends once the
builder has taken the 40 coefficients, which it does when the image's turn
comes, so this can be a whole build or more after the last beat. The commands
behind it wait until then. An error response aborts the command after the
outstanding beats drain, leaves every bank and
coefficient set unchanged, sets ``DMA_STATUS.ERROR`` and
``IRQ_STATUS.DMA_ERROR``. Every command that ends, with or without an error,
sets ``IRQ_STATUS.DMA_DONE`` and counts in ``DMA_STATUS``. Image and metrics
commands ignore ``DMA_LEN``, and a capture command naming an input that the
build does not have exports input 0. A metrics export writes one beat per
chain: ``{CH_OBS, CH_UPDATES, CH_POWER, CH_ERR}``. The beat is full, so the
cancellation energy sums are not exported and are read from ``CH_CANCEL1``
and ``CH_CANCEL2``. Write responses other than OKAY abort the command in the
same way.

A table load reads 320 bytes in the image format into a staging buffer and,
when every beat has arrived with OKAY, writes them into point POINT of chain
CHAIN (Temperature interpolation). It ignores ``DMA_LEN``. A table export
ignores ``DMA_LEN`` and writes 161 beats from ``DMA_ADDR``: beat ``20k + m``
holds coefficient ``2m`` of point ``k`` in bits [63:0] and coefficient
``2m + 1`` in bits [127:64], for k = 0..7 and m = 0..19, and beat 160 holds
POINT_VALID in bits [7:0] and the chain in bits [13:8], every other bit
zero. Bit ``k`` of POINT_VALID is set when point ``k`` was valid from the
first to the last read of its words. The words of a point that is not valid
are exported as the table holds them and are not defined.

A capture export writes the capture buffer of the chosen input as its last
capture left it. It reads no other buffer, and the other input goes on
capturing meanwhile. Beat ``n`` goes to ``DMA_ADDR + 16 n`` in the order of
the table, and the export stops after ``DMA_LEN`` bytes or after the trailer,
whichever comes first, so a full export is 5,153 beats (82,448 bytes). Word
``k`` of a beat is bits ``[32k+31:32k]``, and a sample word has I in the low
half. Sample index ``n`` counts from the capture start (Capture).

.. list-table:: Capture export
   :header-rows: 1

   * - Beats
     - Contents
   * - 0 to 4,095
     - beat ``n``: ``x``, ``y``, ``xA`` and ``xB`` of sample index ``n`` in
       words 0 to 3, with ``xA`` and ``xB`` as the actuator takes them, so
       zero for a neighbor that is not live
   * - 4,096 to 5,119
     - beat ``4,096 + m``: observation samples ``4m`` to ``4m + 3`` in words 0
       to 3
   * - 5,120 to 5,151
     - beat ``5,120 + m``: bit ``i`` is the clip hit of sample index
       ``128m + i``
   * - 5,152
     - trailer

.. list-table:: Export trailer
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - [5:0]
     - CHAIN
     - the captured chain
   * - [15:8]
     - BANK_GEN
     - the chain's bank generation at the capture start
   * - [16]
     - LIVE_A
     - neighbor A was live for the capture
   * - [17]
     - LIVE_B
     - neighbor B was live for the capture
   * - [24]
     - COMPLETE
     - the capture completed; after an abort the buffer holds part of a
       capture and this bit is low
   * - [62:32]
     - ENV_LIMIT
     - envelope of a clipped sample, ``min(C*C, 2^31 - 1)`` with the chain's
       CFR on and ``2^31 - 1`` with it bypassed, ``C`` being the clip level
       at the capture start

Every other trailer bit is zero, and every field is zero for a buffer that
has held no capture since reset. The sample and clip hit beats of such a
buffer are not defined. The clip hits, the neighbor liveness and ``ENV_LIMIT``
are what the solver takes for the basis (Solver), so software can rebuild its
columns from the export and the chain's ``ENV_SHIFT``.
