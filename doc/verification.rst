Gorontalo-DPD verification
==========================

The top-level testbench drives ``gd_top`` at its ports only and compares
every output sample of every chain, bit for bit and in every cycle, with a
transaction-level reference model. The model and the tests are written from
the interface specification (Gorontalo-DPD interface specification). Expected
values come from the model or from the specification, never from the design.

Testbench
---------

The testbench is a set of plain SystemVerilog classes in ``dv/tb``. They are
connected to the design through one interface, ``gd_tb_if``, which also
keeps a copy of every port as it was at the last rising edge. Every class
drives its inputs at the falling edge and reads only these copies, so no
class depends on the order in which the simulator runs processes at an edge.

.. list-table::
   :header-rows: 1

   * - Class
     - Role
   * - ``gd_apb_driver``
     - APB4 transfers, one at a time, optionally with the setup phase placed
       in a given cycle
   * - ``gd_radio``
     - slot strobe with a programmable period (184,320 cycles by default,
       shorter in the tests) that can be held and restarted, and the TDD
       downlink gate
   * - ``gd_tx_source``
     - transmit samples for all chains: zero, random, full scale, a sum of
       tones on a 1,024-point grid, and the same with noise and peaks, with
       optional bursts of ``s_tx_valid`` (with random data while it is low)
       and samples injected at chosen cycles
   * - ``gd_dac_monitor``
     - history of ``m_tx_data`` for the latency measurement
   * - ``gd_obs_receiver``
     - stand-in observation receiver: zero, or a delayed copy of the output
       of the chain that ``m_obs_sel`` selects while ``m_obs_en`` is high,
       kept off full scale
   * - ``gd_axi_memory``
     - AXI4 completer with random latency, random ready and valid on every
       channel, a stall switch, and SLVERR or DECERR on chosen beats
   * - ``gd_scoreboard``
     - steps the model once per cycle, compares ``m_tx_valid`` and
       ``m_tx_data`` of every chain, checks every APB response against the
       model (PSLVERR, read data under the model's mask, wait states)
   * - ``gd_env``
     - builds the above, starts them, and applies resets

``tb_top`` instantiates ``gd_top`` with ``GD_NUM_CHAINS`` and ``GD_NUM_OBS``
and holds the port assertions and a cycle watchdog. A test that runs past its
cycle budget ends with ``$fatal``. The test is chosen with ``+TEST=name`` and
the budget can be changed with ``+CYCLES=n``. A passing test prints ``PASS``
as its last line. Every failed check calls ``$error``, and a test with errors
ends with ``$fatal``.

.. list-table:: Port assertions
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``reset_quiet_a``
     - one cycle after ``rst_n`` is seen low, ``PREADY``, ``m_tx_valid``,
       ``m_tx_data``, ``m_obs_en``, ``irq`` and every AXI valid and ready
       output are low
   * - ``aw_stable_a``, ``w_stable_a``, ``ar_stable_a``
     - a valid that is not accepted stays high with its payload unchanged
   * - ``aw_fields_a``, ``ar_fields_a``
     - identifiers zero, size 4, INCR, lock, cache, prot and qos zero
   * - ``switch_still_a``
     - ``m_obs_sel`` moves only when ``m_obs_en`` is low in that cycle and
       the cycle before

The AXI memory model also checks that no burst crosses a 4 KiB boundary,
that read bursts have at most 16 beats, that at most 4 read bursts are
outstanding, and that ``WLAST`` marks the last beat of each write burst.

Reference model
---------------

``dv/model/gd_model.c`` is plain C99 called through DPI-C. It keeps its state
per chain and steps all chains once per clock cycle with the sampled inputs
of that cycle, because the neighbor terms couple the chains. A sample entering
in cycle ``k`` is the model's sample ``k``, and the model's expected output
for cycle ``k`` is its output for sample ``k - 96``. The CFR stages are
evaluated with the fixed lookahead that the pulses need (stage 1 decides the
peak at ``k - 2`` and outputs ``k - 34``, stage 2 decides ``k - 36`` and
outputs ``k - 68``), so every output is known well before it is compared.

The model covers:

* the reciprocal square root table, peak detection with windows of 1, 3 and 5
  and ties to the earlier sample, the cancellation amplitude, 8 allocators
  per stage that are free again 64 samples after their claim, the symmetric
  pulse, the blackout of ``B - 31`` to ``B + 31`` at commit boundaries, the
  rounding, ``sat16``, the hard clipper and its clamped envelope, and CFR
  bypass,
* the actuator address, the 16 branches, interpolation, the exact sum, the
  rounding and saturation, DPD bypass, and neighbor samples gated by the
  neighbor's enable,
* the LUT build from a coefficient set with the power table, and the
  identity set,
* bank roles with the swap and rollback table (including the judged rule),
  refused rollbacks, invalidation by a change of ``ENV_SHIFT`` or the
  neighbor offsets, the bank generation and the update counters,
* commits (``B`` is the sample 32 cycles after the strobe, settings follow
  ``B`` by sample index in every unit, a ``COMMIT`` completing in the strobe
  cycle waits for the next strobe, pending ends 136 cycles after the
  applying strobe), output gating (zero for a disabled chain and in every
  cycle with ``m_tx_valid`` low, while the zero sample still feeds the memory
  taps and the CFR) and the latency of 96 cycles,
* the register file: reset values, access types, ``PSTRB``, and every
  refusal that the specification defines.

An APB access is taken to see the register state of any cycle from its setup
cycle to the cycle in which it completes. When that state changes inside the
access (for example pending ends between setup and completion), the model
accepts either answer and follows the one the design gave.

The model does not see four events at the ports, so the tests report them to
it: a shadow bank becoming ready (seen as ``CH_STATUS.SHADOW`` equal to 2), a
coefficient image delivered by the DMA without error, the judged bit set by a
passing observation, and whether the observation loop is running. To keep
these reports exact, the tests hold the slot strobe while a build runs and
issue rollbacks well away from any boundary. Mutes raised by the guard, the
observation loop and the solver are not modeled. The tests keep the guard
limits at their reset values and the adaptation withheld.

``dv/model/gd_model_test.c`` is the model's own check: table entries worked
by hand, a single cancelled peak, the clipper, the blackout edges, the ninth
peak in a window, commit timing, the refusals, interpolation, a memory tap, a
neighbor tap and the bank role sequence. It runs in the simulator as the test
``model_self_test`` and builds alone with ``-DGD_MODEL_TEST_MAIN``.

Plant models and target checks
------------------------------

``dv/plant/gd_plant.c`` models the radio around ``gd_top`` in C99 through
DPI-C and steps once per clock cycle. Each chain drives its own PA, a memory
polynomial of odd and even orders 1 to 7 over three taps. Its nominal
coefficients fit a Rapp curve (saturation at 0.9 of full scale, smoothness 1)
with 20 degrees of AM/PM at saturation. Every coefficient is spread by 5 % per
chain from the run's seed. Each PA input adds chains c-1 and c+1 through a
factor of about -30 dB, and a slow drift of 0.1 dB and 2 degrees (periods of
1.5 to 3 million cycles) scales it. Each observation receiver follows
``m_obs_sel`` and ``m_obs_en``. After every select change or enable it adds a
ringing transient that starts at 1.2 of full scale and falls below the noise
within about 530 cycles, so a capture started inside the settle time would
abort on overrange. The receiver delays the switch output by 40 cycles,
applies a fixed complex gain, adds noise at -70 dBFS, then rounds and
saturates at full scale. The drawn parameters are written to ``plant.txt`` in
the run folder.

``dv/py/ofdm.py`` makes the 100 MHz OFDM test signal (3,276 subcarriers at
30 kHz, QPSK, 16QAM and 64QAM per resource block, -15 dBFS) at test time.
``scripts/design_pulse.py`` designs the cancellation pulse in
``dv/tests/cases/pulse_ofdm100.hex``. ``dv/py/check_cfr.py`` computes the
0.01 % CCDF peak-to-average ratio and the EVM against the uncut signal.
``dv/py/check_loop.py`` computes the ACLR at the modeled PA output, exports
every capture through the DMA, solves each update again in double precision
with the 40-column basis, and reproduces every dumped PA output from the
plant parameters to 1e-9 before it reports a figure. The solution in double
precision serves as the floating-point model of alignment and solver.
``loop_obs1`` and ``loop_obs2`` compare with that solution applied with the
same step sequence as the hardware, and ``loop_obs1_undamped`` with the last
update applied in full.

Tests
-----

All top-level tests build with 4 chains and one observation input unless the
table says otherwise. Every test compares every output sample and checks
every APB response. The datapath tests end by comparing ``CH_CLIP``,
``CH_SAT``, ``CH_OVF`` and ``CH_UPDATES`` of every chain with the model after
the traffic has drained, and measure the latency of every chain with one
marker per chain after a silence, spaced so that a neighbor's marker cannot
be taken for the chain's own.

.. list-table::
   :header-rows: 1

   * - Test
     - Stimulus
     - Cover points
   * - ``model_self_test``
     - the model alone
     - hand-worked cases listed above
   * - ``top_reg_access``
     - reset values, random writes with random strobes, unmapped and
       read-only addresses, ``CFR_WIN`` of 3, ``MU`` of 0, ``CH_ENV`` with
       constrained-random offsets against random ``DPD_EN`` in the shadow
       and active copies, writes while a commit is pending, ``DMA_CMD``
       with the bus stalled until the queue is full
     - every PSLVERR case, interrupt on the end of pending, queue level 4
       at the refusal, metrics export after the queue drains
   * - ``top_commit_timing``
     - ``COMMIT`` completing in the strobe cycle and one cycle before it,
       ``COMMIT_STATUS`` read on both sides of the end of pending, pulse
       table writes in every cycle of a pending window (even and odd
       cycles), under peaky traffic with CFR on
     - commit waits a slot, pending ends 136 cycles after the strobe,
       refused writes leave the tables unchanged
   * - ``top_bypass_datapath``
     - CFR and DPD bypassed, random full-range, full-scale, tone and peaky
       traffic with bursts, a commit
     - latency 96 on every chain after reset and after a commit, zero output
       while ``m_tx_valid`` is low
   * - ``top_bypass_obs2``
     - ``top_bypass_datapath`` built with two observation inputs
     - the same in the second variant
   * - ``top_cfr_random``
     - random thresholds, windows, clip level, pulses and ``CFR_EN`` per
       chain, committed five times under peaky traffic with noise
     - all windows, allocator overflow, clipping, commits under traffic
   * - ``top_cfr_boundary``
     - a peak on every chain at each offset from ``B - 40`` to ``B + 40``
       of a commit boundary, once for stage 1 and once for stage 2, with
       new settings and pulses at every commit
     - blackout edges at ``B - 32``, ``B - 31``, ``B + 31`` and ``B + 32``,
       pulse and threshold by peak index
   * - ``top_dpd_init``
     - ``CH_CMD.INIT`` on every chain twice, strobe after every shadow is
       ready
     - identity LUT, first swap and an unjudged swap, roles through
       ``CH_STATUS``, latency before and after
   * - ``top_dpd_dma``
     - random neighbor offsets and shifts, random coefficient images loaded
       through the DMA from random addresses (some crossing 4 KiB), an image
       with SLVERR and one with DECERR, a set that saturates
     - bit-exact LUT build and actuator, bus errors change nothing,
       ``DMA_STATUS.ERROR`` and ``IRQ_STATUS.DMA_ERROR``, ``CH_SAT``
   * - ``top_bank_rollback``
     - identity on every chain, refused rollbacks, one observation of chain
       0 with the update withheld, then images, rollbacks, a rollback with a
       ready shadow and a rollback during a build
     - every row of the role table, refusal and ``RB_REFUSED``, bank
       generation, ``CH_UPDATES``, latency after every boundary
   * - ``top_chain_disable``
     - images with strong neighbor terms, random ``CH_CTRL.ENABLE`` masks
       committed under traffic
     - output gating and neighbor gating by sample index
   * - ``top_obs_capture``
     - chain 0 eligible with its update withheld, the scheduler enabled
       with a settle time of 64 cycles and then a random one, no strobe,
       downlink always open, the receiver stand-in copying the chain's output
     - a completed observation and no abort when no abort condition is
       present
   * - ``top_reset_traffic``
     - resets of 1 to 12 cycles in mid-traffic, during a pending commit and
       during an image load, each followed by an APB access whose setup is
       in the first cycle after reset
     - outputs zero in reset, pipeline empty after reset, registers at
       reset values, first access without wait state
   * - ``top_random_start``
     - ``top_bypass_datapath`` from a random initial state of ``gd_top``
       with a reset of one cycle
     - reset clears every state that reaches a port
   * - ``top_full_array``
     - two rounds of ``top_cfr_random`` with 64 chains
     - every chain of the shipped size bit-exact

Running
-------

``make test`` runs every test of ``dv/tests.list`` in the simulator. The
top-level tests use ``dv/tests/top_obs1.f`` or ``dv/tests/top_obs2.f``, which
read the design's file list, the memory models and ``dv/tb/tb.f``. The chain
count is set with ``+define+GD_NUM_CHAINS=n``. Tool commands are in
``tools/``.

For line and branch coverage the same testbench builds in Verilator with
``--binary --timing --assert`` and the same file list. Verilator stops at the
first ``$error`` unless the run is given ``+verilator+error+limit+n``.

Formal proofs
-------------

Four invariants of the LUT banks and the observation loop are proved in
SymbiYosys at 4 chains. Each harness in ``dv/formal`` states its properties as
single-expression assertions over monitor registers. The same properties run
in simulation, under the same names, as concurrent assertions in
``dv/sva/gd_bank_sva.sv`` and ``dv/sva/gd_obs_sva.sv``. ``make formal`` runs
every ``.sby`` file of ``dv/formal`` and fails on any result other than the one
the file expects, an undecided proof or a timeout of 30 minutes included.

.. list-table:: Properties
   :header-rows: 1

   * - Invariant
     - Properties
     - Rule
   * - one bank generation per output sample
     - ``reads_one_bank``, ``reads_active``, ``boundary_read_new_active``,
       ``roles_permutation``, ``roles_change_at_boundary``,
       ``active_moves_at_boundary``, ``gen_moves_at_boundary``,
       ``gen_moves_with_active``, ``read_gen_in_force``
     - The 16 reads of a cycle address one bank, the active bank or, at a
       boundary read, the bank that becomes active. Roles change only at a
       boundary read. The generation changes exactly when the active bank
       changes or an invalidation arrives.
   * - a bank being read is never written
     - ``write_while_building``, ``write_to_shadow``, ``write_not_active``,
       ``write_not_read``
     - Writes go only to a building shadow, never to the active bank or to the
       bank read in the same cycle.
   * - the switch never moves during a capture
     - ``select_moves_disabled``, ``enable_after_pick``, ``pick_while_idle``,
       ``start_settled``, ``start_gate_open``, ``start_once``,
       ``start_when_ready``, ``window_holds_enable``, ``window_holds_select``,
       ``abort_closes``
     - The select moves only with the enable low in that cycle and the one
       before. A capture starts once settle has elapsed with ``dl_gate`` high
       and the buffer free, and the enable and select hold from the start to
       the last observation sample and on until done or abort.
   * - revisit bound
     - ``revisit_bound``
     - While a chain stays eligible, fewer than N + ceil(N / SHARE) picks of
       other chains are made, N being the chains eligible at some cycle of
       the wait.

.. list-table:: Results of ``make formal``
   :header-rows: 1

   * - Proof
     - Unit and size
     - Engine
     - Result
     - Time
   * - ``gd_bank``
     - ``gd_bank``, one chain
     - ``abc pdr``
     - proved, unbounded
     - 2 s
   * - ``gd_obs_switch``
     - ``gd_obs``, one input serving 4 chains
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 3 s
   * - ``gd_obs2_switch``
     - ``gd_obs``, input 1 of the two-input build
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 1 s
   * - ``gd_obs_revisit_share1``
     - ``gd_obs``, 4 chains, SHARE 1
     - ``abc pdr``
     - proved, unbounded
     - 96 s
   * - ``gd_obs_revisit_share2``
     - ``gd_obs``, 4 chains, SHARE 2
     - ``abc pdr``
     - proved, unbounded
     - 91 s
   * - ``gd_obs_revisit_aborts``
     - ``gd_obs``, 4 chains, SHARE 1, aborted waits judged
     - ``abc pdr``
     - fails as expected, counterexample of 21 cycles
     - 8 s

Every proof starts from reset and leaves all other inputs free. In
``gd_bank`` the RAM wrapper ``gd_ram_1r1w`` is replaced by a model without
storage, because the properties concern addresses and enables only. The
revisit proofs hold ``OBS_CTRL.SHARE`` constant and cut the settle, capture
length, capture delay and overrange counters of ``gd_obs`` to free values, so
a capture may end at any time. The switch proofs carry lemmas that tie the
monitors to the state register and counters of ``gd_obs``, so that induction
closes over the 4,096-cycle capture.

Two rules are narrower than a plain reading of the invariants. The generation
also advances at an invalidation, which arrives with the commit and not at a
boundary read. The revisit bound is judged only for waits without an aborted
capture, because an aborted chain keeps its age and is picked again. A chain
whose every capture aborts therefore holds off the others without limit, as
``gd_obs_revisit_aborts`` shows.
