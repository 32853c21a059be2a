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
       optional bursts of ``s_tx_valid`` (with random data while it is low),
       samples injected at chosen cycles and zero samples around every strobe
   * - ``gd_dac_monitor``
     - history of ``m_tx_data`` for the latency measurement
   * - ``gd_obs_receiver``
     - stand-in observation receiver: zero, or a delayed copy of the output
       of the chain that ``m_obs_sel`` selects while ``m_obs_en`` is high,
       kept off full scale
   * - ``gd_axi_memory``
     - AXI4 completer with random latency, random ready and valid on every
       channel, a stall switch, SLVERR or DECERR on chosen beats, and read
       data, a write response and every ready offered in a chosen cycle
   * - ``gd_scoreboard``
     - steps the model once per cycle, compares ``m_tx_valid`` and
       ``m_tx_data`` of every chain, checks every APB response against the
       model (PSLVERR, read data under the model's mask, wait states), and
       passes the switch ports to the model. ``CH_TEMP`` and ``CH_TSTAT``
       reads are compared only in the tests that ask for it
       (``gd_model_temp_checks``).
   * - ``gd_temp_driver``
     - temperature readings on ``s_temp_*``, one per cycle, queued or placed
       in a chosen cycle (also inside a reset)
   * - ``gd_env``
     - builds the above, starts them, and applies resets

``gd_tb_dut`` holds the ``gd_top`` instance with ``GD_NUM_CHAINS`` and
``GD_NUM_OBS``, the port assertions, the cover points and a cycle watchdog.
Its only port is the interface, so ``tb_top`` and the plant testbench
instantiate the same module. A test that runs past its
cycle budget ends with ``$fatal``. The test is chosen with ``+TEST=name`` and
the budget can be changed with ``+CYCLES=n``. A passing test prints ``PASS``
as its last line. Every failed check calls ``$error``, and a test with errors
ends with ``$fatal``.

.. list-table:: Port assertions
   :header-rows: 1

   * - Assertion
     - Rule
   * - ``reset_handshake_a``
     - in every cycle in which ``rst_n`` is low, the first included, and in
       the ``GD_RESET_DELAY`` + 1 cycles after it, ``PREADY``,
       ``m_tx_valid`` and every AXI valid and ready output are low
   * - ``reset_quiet_a``
     - ``GD_RESET_DELAY`` + 1 cycles after ``rst_n`` is seen low,
       ``PREADY``, ``m_tx_valid``, ``m_tx_data``, ``m_obs_en``, ``irq`` and
       every AXI valid and ready output are low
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

The cover points are sampled in ``gd_tb_dut`` from the ports, and from the
registers as the APB transfers show them. They are plain coverpoints and
crosses, because Verilator ignores ``binsof`` and returns zero from
``get_coverage``, so the figures are read from the coverage data.
``make coverage`` lists every bin in its report and fails when a bin of
``corner_cg`` has no hit over the tests run. ``commit_in_strobe`` is hit by
``top_commit_timing`` and ``rollback_while_building`` by ``top_bank_rollback``.
The other four are hit only by the loop tests through the plant testbench
(``loop_case_disable``, ``loop_case_uplink``, ``loop_case_low_drive`` and
``loop_case_rank``).

.. list-table:: Cover groups
   :header-rows: 1

   * - Group
     - Sampled at
     - Points
   * - ``apb_cg``
     - every completed APB transfer
     - register kind, read or write, ``PSLVERR``, and their cross
   * - ``commit_cg``
     - every strobe after a ``COMMIT`` write
     - write completing in the strobe cycle, one cycle before or earlier,
       crossed with whether the strobe applies a commit
   * - ``reset_cg``
     - the end of every reset
     - length (1, 2 to 4, 5 to 12, longer), input valid, an APB access and
       an AXI transfer offered in the first cycle of reset
   * - ``axi_read_cg``, ``axi_resp_cg``, ``axi_write_cg``
     - every AR, R and B handshake
     - burst length 1 to 16, burst ending at a 4 KiB boundary, OKAY, SLVERR
       and DECERR
   * - ``switch_cg``
     - every rise of ``m_obs_en``
     - the selected chain
   * - ``status_cg``
     - every ``CH_STATUS`` read
     - shadow state, ``RESULT``, every flag, the role-table cross of shadow
       state, active valid, judged and last-good valid, probation with muted
   * - ``irq_cg``
     - every ``IRQ_STATUS`` read
     - each cause seen set
   * - ``corner_cg``
     - the event
     - the corner cases below
   * - ``temp_cg``
     - every ``CH_TSTAT`` read
     - ``STEP_RESULT``, every flag, hold crossed with the result
   * - ``temp_corner_cg``
     - the event
     - the temperature cases below
   * - ``carrier_cg``
     - every accepted ``COMMIT`` write with ``CFR_SHAPE.EN`` set in the
       shadow copy
     - enabled carriers, 0 to 4
   * - ``shape_corner_cg``
     - the event
     - the shaping cases below

.. list-table:: Corner cases
   :header-rows: 1

   * - Bin
     - Seen when
   * - ``commit_in_strobe``
     - a ``COMMIT`` write completes in the strobe cycle
   * - ``disable_mid_capture``
     - a strobe applies a commit that clears ``CH_CTRL.ENABLE`` of a chain
       whose switch has been enabled for longer than ``OBS_SETTLE`` cycles
   * - ``uplink_mid_capture``
     - ``dl_gate`` falls while such a switch is enabled
   * - ``rollback_while_building``
     - ``CH_CMD.ROLLBACK`` is written while the last ``CH_STATUS`` read of the
       chain showed the shadow building
   * - ``rank_no_update``, ``low_drive_no_update``
     - a ``CH_STATUS`` read shows ``RESULT`` rank or low drive

The temperature bins take a chain's step as the last ``CH_TSTAT`` read of it
showed it, and count a request only when that read is at most 256 cycles old.
``make coverage`` requires every one of them, as it does the corner cases.

.. list-table:: Temperature cases
   :header-rows: 1

   * - Bin
     - Seen when
   * - ``step_absolute``, ``step_delta``
     - a ``CH_TSTAT`` read shows ``STEP_STARTED`` newly set, and the last
       ``CH_TEMP`` read of the chain showed ``T_SET`` none or a temperature
   * - ``hold_rollback``, ``hold_bound``
     - a read shows ``HOLD`` newly set, with ``STEP_RESULT`` other than 2 or
       equal to 2
   * - ``rollback_step_waiting``, ``rollback_step_started``
     - ``CH_CMD.ROLLBACK`` is accepted while the chain's step was seen queued
       or started
   * - ``init_or_image_step_waiting``, ``init_or_image_step_started``
     - ``CH_CMD.INIT`` or an image load ``DMA_CMD`` for the chain is accepted
       in the same states
   * - ``load_while_due``
     - a read shows ``DUE`` with no step queued or started while an image or
       table load of the chain is in transfer
   * - ``table_load_step``
     - a table load of the chain is accepted while its step is queued or
       started
   * - ``save_step_started``
     - ``CH_CMD.SAVE`` is accepted while the chain's step is started
   * - ``strobe_step_waiting``, ``strobe_step_started``,
       ``commit_step_waiting``, ``commit_step_started``
     - a strobe without or with a commit comes while a step is queued or
       started (mutes, invalidations, grid and ``ADAPT_EN`` commits)
   * - ``reading_at_step_start``
     - ``STEP_STARTED`` is newly seen while the port has carried readings of
       the chain in each of the last 8 cycles
   * - ``clear_in_point_write``
     - a strobe applies a commit that changes ``TEMP_GRID`` within 400 cycles
       of the last beat of a table load

The shaping bins follow the shadow ``CFR_SHAPE.EN`` and the synthesis span of
the specification from the writes that the bus shows. ``make coverage`` requires
every one of them.

.. list-table:: Shaping cases
   :header-rows: 1

   * - Bin
     - Seen when
   * - ``commit_in_strobe``
     - a ``COMMIT`` write with ``EN`` set completes in the strobe cycle
   * - ``commit_during_synthesis``
     - a ``COMMIT`` write with ``EN`` set was set up while a synthesis ran
   * - ``write_while_pending``
     - a write to ``CFR_SHAPE`` or a carrier register is refused
   * - ``restart``
     - a write starts a synthesis while another runs

Alignment unit testbench
~~~~~~~~~~~~~~~~~~~~~~~~

``tb_gd_align`` compares the aligner with a model of its own. The peak lag is
chosen on the lag power of the specification (Alignment), with its common
shift, its 16-bit truncation and ties to the lower lag, so a true delay close
to half a sample gets the lag that the truncated powers give. The
observation is then interpolated by the 8-tap interpolator of the
specification at the kept estimate, which the testbench checks against the
rule of the specification (Delay estimate) at every capture. The model takes
the exact window sums from the interpolated observation, and they must equal
the aligner's. From them it forms the inverse gain and the error ``e`` as the
specification gives them (Error stream), and every beat of ``e`` must equal
the model's exactly. One capture has an attenuated receiver, whose inverse
gain clamps, and one a silent receiver, for which ``e`` equals ``x``. Over
seeds 1 to 11 the capture with a true delay of 3.5 samples took lag 3 on seven
seeds and lag 4 on four, in agreement with the model on each. The gain and
the fresh estimate are compared in real arithmetic, to 4/16384 and to 0.1
sample of the true delay.

Bound checkers
--------------

Every unit carries a checker module in ``dv/sva``, bound to each of its
instances, so the unit testbenches and the top-level testbench run the same
assertions. ``dv/sva/gd_lib_sva.f`` holds the checkers of the library and
``dv/sva/gd_sva.f`` adds those of the other units. A checker is disabled while
the reset of its unit is low, and it takes that reset from the unit's own
reset stage. The exception is ``gd_top_port_sva``, which checks the
handshakes at the ports of ``gd_top`` against ``rst_n`` at the pin.

.. list-table::
   :header-rows: 1

   * - Checker
     - Bound to
   * - ``gd_fifo_sva``, ``gd_recip_seq_sva``
     - ``gd_fifo``, ``gd_recip_seq``
   * - ``gd_ram_1r1w_sva``, ``gd_ram_1rw_sva``
     - ``gd_ram_1r1w``, ``gd_ram_1rw``
   * - ``gd_regs_sva``
     - ``gd_regs``
   * - ``gd_cfr_sva``
     - ``gd_cfr_stage``
   * - ``gd_act_sva``, ``gd_bank_sva``
     - ``gd_act``, ``gd_bank``
   * - ``gd_chain_gen_sva``
     - every chain of ``gd_top_array`` (through ``gd_top_array_sva``)
   * - ``gd_lutb_sva``, ``gd_solve_sva``, ``gd_solve_store_sva``
     - ``gd_lutb``, ``gd_solve``, ``gd_solve_store``
   * - ``gd_obs_sva``, ``gd_cap_sva``, ``gd_top_loop_sva``
     - ``gd_obs``, ``gd_cap``, ``gd_top_loop``
   * - ``gd_guard_sva``, ``gd_guard_chain_sva``
     - ``gd_guard``, ``gd_guard_chain``
   * - ``gd_temp_sva``, ``gd_temp_table_sva``
     - ``gd_temp``, ``gd_temp_table``
   * - ``gd_dma_sva``
     - ``gd_dma``
   * - ``gd_top_port_sva``
     - ``gd_top``

The simulator evaluates ``disable iff`` on current values. The reset of a unit
is a register output and rises at the edge that ends the unit's last cycle of
reset, so an attempt that starts at that edge is not disabled, although its
first cycle was sampled with the reset low. After a reset of one cycle the
unit has run on as without reset in that cycle, and such an attempt can meet
a true antecedent and then the reset values of the next cycle. The checkers
therefore keep two rules:

* A property that looks ahead (``|=>`` or ``##``) also requires ``rst_n`` in
  its first cycle, as sampled.
* A property that compares a cycle with an earlier one (``$past``,
  ``$stable``, ``$changed``, ``$rose``, ``$fell``) also requires ``rst_n`` in
  every earlier cycle it reaches, because the edge that applies a reset of one
  cycle already loads the reset values. One cycle back this is
  ``$past(rst_n)``. ``gd_bank_sva`` and ``gd_chain_gen_sva`` use the monitor
  register ``rst_n_last`` for it, and ``gd_guard_sva`` counts the cycles since
  its unit left reset (``run_cycles``) for the look-backs of 3 and 5 cycles.

Neither rule changes a check in a cycle in which the reset is high. The checks
of the reset itself (``!rst_n |=> ...``) have no disable. Note that
``select_moves_disabled`` leaves out the first cycle after a reset, because
the select takes its reset value at the edge at which the enable falls, as
the specification (Clock and reset) prescribes. The port assertion
``switch_still_a`` leaves out the cycles around a reset as well.

``gd_top`` closes ``s_apb_pready``, the AXI valid and ready outputs and
``m_tx_valid`` in the first cycle of a reset at the pin, two cycles before the
units see it. The protocol of these handshakes is therefore checked where they
leave ``gd_top``, by ``gd_top_port_sva``: every handshake output low from the
first cycle of a reset to cycle R+2, ``PREADY`` only in an access phase and
for one cycle, and every AXI valid held with a stable payload until its
ready. The unit checkers keep their checks of the unit's own outputs, which
the unit testbenches rely on. ``gd_regs_sva`` leaves out a ``PREADY`` of an
access whose ``PSEL`` the manager dropped before it, because in ``gd_top``
that happens only in the first cycles of a reset, while the register file
still runs and may answer. The DMA needs no such exception, because
``gd_top`` closes its AXI inputs over the same cycles.

The RAM wrappers ``gd_ram_1r1w`` and ``gd_ram_1rw`` have no reset. Both of
their checkers take their start from one module, ``gd_ram_start``, and check
addresses from the rising edge ``GD_RESET_DELAY`` + 1 after time zero on, once
the enables are known. By then a reset asserted from time zero has reached the
logic that drives the ports. The count of edges is needed in a two-state random
start, where the enables are never unknown.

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
  neighbor offsets, the bank generation, stale rollback requests, probation
  and the update counters,
* the guard: slot counts, limits, mutes of the output and of the neighbor
  samples, ``CH_STATUS.MUTED``, ``IRQ_STATUS.FAULT``, ``FAULT_LO``,
  ``CH_POWER``, the rollback requested by a mute on probation and
  ``CLEAR_FAULT``,
* commits (``B`` is the sample 32 cycles after the strobe, settings follow
  ``B`` by sample index in every unit, a ``COMMIT`` completing in the strobe
  cycle waits for the next strobe, pending ends 136 cycles after the
  applying strobe), output gating (zero for a disabled chain and in every
  cycle with ``m_tx_valid`` low, while the zero sample still feeds the memory
  taps and the CFR) and the latency of 96 cycles,
* the register file: reset values, access types, ``PSTRB``, and every
  refusal that the specification defines,
* the error code of ``CH_ERR`` from the exact sums (``gd_model_error_code``,
  with 128-bit products) and the verdict on two codes under the written
  ``GUARD_MARGIN`` (``gd_model_verdict_fails``). The model does not see the
  sums, so the tests call these with the sums of an exported capture or
  with the codes read from ``CH_ERR``. ``dv/py/error_code.py`` is a second
  implementation for the scripts, and the two gave the same code on 200,000
  random sums.
* the noise-shaped pulse (``dv/model/gd_model_shape.c``): the carrier
  registers, the pulse synthesis with its sine table, the complex tables
  loaded at a commit from the synthesis or from the real pulse tables, the
  complex allocators with the conjugate taps before the peak, and the
  cancellation energy of each stage summed by peak index over the slots
  between boundaries.

The model follows ``PULSE_STALE`` and the ``COMMIT`` hold to the cycle as the
specification gives them (Pulse synthesis and commit hold), and the
scoreboard compares the wait states of every ``COMMIT`` with the model's,
while every other global register must answer with none. ``CPULSE1`` and
``CPULSE2`` reads are compared only when no synthesis is running and none was
abandoned since the last one ended. ``CH_CANCEL1`` and ``CH_CANCEL2`` change
in the cycles that the specification gives (Cancellation energy), and a read
whose access spans a change is not compared.

An APB access is taken to see the register state of any cycle from its setup
cycle to the cycle in which it completes. When that state changes inside the
access (for example pending ends between setup and completion), the model
accepts either answer and follows the one the design gave.

The model does not see some events at the ports, so the tests report them to
it: a shadow bank becoming ready (seen as ``CH_STATUS.SHADOW`` equal to 2), the
start of a temperature step (seen as ``CH_TSTAT.STEP_STARTED``, which the
design also shows while the step reads and computes, so the test reports it
once the shadow is ready or ``HOLD`` shows a failed bound check), a
coefficient image or table point delivered by the DMA without error, the judged bit set by a
passing observation (which also stores a metric), an init queued with a
rollback whose build starts only after the rollback has taken effect
(``gd_model_init_request``, because the model drops every init and image
requested while a rollback of the chain is pending), and whether the observation loop is running. The other outcomes of the loop are read from ``CH_STATUS``
once the scheduler is stopped and every chain is out of flight, with the strobe
held. A rollback requested by the loop (a failed verdict, or an overrange fault
or renewal on probation) is handed over with ``gd_model_guard_rollback``, which
also ends probation, and the renewal and fault bits with ``gd_model_renewed``
and ``gd_model_faulted``. Those bits then stay until ``CLEAR_FAULT``. A
reported overrange fault also sets the chain's bit in ``FAULT_LO`` or
``FAULT_HI`` and raises ``IRQ_STATUS.FAULT``. While the loop runs, the model
does not compare them. To keep these reports exact, the tests hold the slot
strobe while a build runs and issue rollbacks well away from any boundary.

The model follows the boundary timing of the specification (LUT banks). For a
strobe in cycle ``t`` it makes the boundary read of B in cycle ``t + 121``.
The roles, valid and judged bits, ``SHADOW``, ``RB_PENDING`` and ``BANK_GEN``
show the swap or rollback from cycle ``t + 122`` and ``CH_UPDATES`` counts it
from ``t + 123``, while the actuator still reads the samples before B from the
old active bank. ``PROBATION`` follows in ``t + 123``, and the model changes
it with the roles and does not compare it for 16 cycles after a change.
``IRQ_STATUS.SWAP`` and ``ROLLBACK`` are not modeled. The invalidation by a
commit that changes ``CH_ENV`` is made in cycle ``t + 2`` of the applying
strobe and shows in ``CH_STATUS`` from ``t + 3``. It empties a ready shadow
and stops an init or image that is building, while an init or image that
still waits behind builds of other chains stays queued and is built after
it. An init written in cycle ``w`` to a builder that is idle with no job
waiting is taken as started in cycle ``w + 5``, or ``w + 6`` when ``w + 5``
is the chain's boundary read, and an invalidation up to that cycle leaves it
queued (LUT banks). Any other job is taken as started once no job of another
chain is ahead of it. A rollback request
raised in cycle ``r`` is
answered in ``r + 1``, behind a boundary read of that cycle, so ``RB_PENDING`` and an emptied shadow show from
``r + 2``. ``RB_REFUSED`` and ``STALE`` show from ``r + 3``, and the model
does not compare them in cycle ``r + 2``. A ``CH_CMD.ROLLBACK`` write that
completes in cycle ``w`` carries the generation of cycle ``w`` and is raised in
``w + 2``. A ``CLEAR_FAULT`` written in cycle ``w`` while such a request waits
drops the mute as usual and clears the sticky bits from ``w + 6``, after the
answer. ``top_rollback_boundary`` still holds its software rollbacks back
in the model, reads the outcome from ``CH_STATUS`` once the boundary has
passed with the input at zero, checks that it is one that the generation rule
allows, and settles the model on it.
The solver's coefficients are not modeled, so the tests withhold its updates
(``SOLVE_MIN_DRIVE`` at 0xffffffff) or stop comparing the output once an update
can be swapped in. A test that lets an update through reports it with
``gd_model_update_ready`` once ``CH_STATUS`` shows it ready, or, on the plant,
reports its swap after the fact from ``CH_UPDATES``. The model takes the
temperature the update carries from the chain's last observation window, which
it follows at ``m_obs_sel`` and ``m_obs_en``. The capture started no earlier
than ``OBS_SETTLE`` cycles after the enable rose and no later than
``4096 + OBS_CDELAY`` cycles before it fell, and the update carries the
reading held over that span. When a reading moved inside the span, ``T_SET``
is not compared until the test settles it. An update implies that the verdict
on its capture passed, so the model also judges the active bank and stores a
metric, and the update goes on probation when it is swapped in.

The guard is modeled by sample index. The slot counts take the power
``(y_i^2 + y_q^2) >> 16`` of the actuator output ahead of the output gating,
the clip hits and the saturations of the samples that leave from the cycle
after the previous strobe up to the strobe cycle. The clip and saturation
counts saturate at ``2^17 - 1``. The counts of the strobe in cycle ``t`` are
compared once the register writes of cycle ``t + 1`` are in, so a limit
written up to ``t + 1`` decides that strobe. A count above its limit is
checked in cycle ``t + 3`` against the mute of that cycle, after a mute
dropped in that cycle. If the chain is not muted then, the mute is raised in
cycle ``t + 4`` and ``IRQ_STATUS.FAULT`` is set in cycle ``t + 6``. A chain
muted already stays muted and sets no ``FAULT``. The chain's output is zero
from the sample that leaves in cycle ``t + 5``. Its samples as a neighbor are
gated eight samples later, from the sample whose own output would leave in
cycle ``t + 13``. ``CLEAR_FAULT`` clears the sticky bits. A ``CLEAR_FAULT``
write completing in cycle ``w`` drops the mute in cycle ``w + 2``, so the
output returns from the sample that leaves in cycle ``w + 3`` and the neighbor
samples eight samples later. Near a strobe over a limit of a muted chain off
probation, a clear up to ``t + 1`` is therefore followed by the mute of
``t + 4``, and a later one leaves the chain unmuted. An ``IRQ_STATUS`` read is
compared with ``FAULT`` as it stood in the read's setup cycle. The probation check of a strobe over a limit is made in
cycle ``t + 3``. A swap that shows in that cycle is on probation for the
check, and an accepted rollback removes the set it brought in. The request is
raised in ``t + 4`` with the generation of the check and answered in
``t + 5``, so the boundary read of a swap in ``t + 3`` to ``t + 5`` makes it
stale, and a boundary read in ``t + 6`` or later applies the accepted rollback
instead of the swap. A software rollback raised in the same cycle and the mute
make one request, which carries the generation of the check. A
``CLEAR_FAULT`` that would act in the cycle of the mute or later is ignored,
sticky bits included, until the banks have answered the mute's request and, if
it was accepted, until the rollback has taken effect. When that rollback was
refused because another rollback was pending, the clear is ignored until the boundary that applies the pending one, and
after a refusal for lack of a valid last-good bank it is served. Probation
starts at a swap of a chain with a stored metric and ends at a rollback, at
an invalidation, or at the check of a strobe whose mute requests the
rollback, whatever the answer, so a later strobe over a limit requests none.
The swap of an init's set
clears the stored metric, and between the init and that swap the probation bit
is not compared. The fault bits, ``FAULT_LO`` and ``CH_POWER`` are compared
only in the tests that ask the model for them with
``gd_model_guard_checks``, and in those tests the scoreboard also compares
``PROBATION`` in every ``CH_STATUS`` read, between a mute's request and its
boundary included.

Temperature interpolation is modeled in ``dv/model/gd_model_temp.c``. It
keeps every chain's reading (in use two cycles after the port carries it, and
dropped in reset, beyond ``NUM_CHAINS`` and at ``0x800``), the 8 points with
their valid bits and clears (a grid commit at its strobe, an invalidation
with the bank invalidation), the eligibility rule, the hold and its end by
temperature or ``TEMP_CLEAR``, ``SAVE`` with its refusals, and ``c(T)``
with the absolute and delta steps and the bound check, bit for bit. Every
bank of the core model carries the temperature of its set and whether a
step built it, so the rollback that removes a step's set starts the hold.
The step is computed when the test reports its start, from the reading,
table and active set of that cycle. The tests keep these still while a step
may start, except where the specification leaves the order free. A step
that the builder drops before it starts is not seen at the ports, so after
such an event ``STEP_RESULT`` is not compared until the test has read and
judged it. ``DUE`` is compared only where the model finds the chain not
eligible, and ``STEP_QUEUED`` only while a step is started. The valid bit of
a point is not compared while a load or ``SAVE`` of it may still write it.

``dv/model/gd_model_test.c`` is the model's own check: error codes worked
by hand (every special case, both branches of the quotient, the rounding
carry into the next exponent and both ends of the range), the verdict on
codes at margins 0, 1.0 and 1.5 and with the largest ``FLOOR``, inits
written from 6 cycles before to 2 cycles after the strobe of an invalidating
commit (aborted up to ``t - 4``), table entries worked by hand, a single cancelled peak, the clipper, the blackout edges, the ninth
peak in a window, commit timing, the refusals, interpolation, a memory tap, a
neighbor tap, the bank role sequence, a mute by the clip limit with its
neighbor term, a mute on probation, a stale rollback, a rollback handed
over from the observation loop, ``c(T)`` worked by hand between points, on
points, beyond the valid points and at both ends of the 13-bit grid, dropped
readings, a saturating delta step, a bound failure with its hold,
``SAVE`` with its refusals, a mute on probation whose rollback is refused, a
strobe over the limit 114 to 118 cycles after the strobe of a swap (rollback
ahead of the swap up to 115, stale request from 116), ``FAULT_LO`` and
``IRQ_STATUS.FAULT`` of a faulted chain that is not muted, limits written in
``t`` to ``t + 2`` around a strobe, ``IRQ_STATUS.FAULT`` read set up in
``t + 5`` and ``t + 6`` and not set by a strobe that finds the chain muted,
clears from ``t - 2`` to ``t + 4`` of a muted chain off probation, the sticky bits
after a ``CLEAR_FAULT`` written while a software rollback waits for its
answer, an init and an image
behind a pending rollback, and the temperature of an update with the
reading moved after its capture, inside it and while it may start.
It runs in the simulator as the test ``model_self_test`` and builds alone
with ``-DGD_MODEL_TEST_MAIN``.

Agreement with the specification
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The model was compared with the specification rule by rule. The observation
loop (scheduling, switch, capture, alignment, guard verdict and solver) and
the DMA lie outside it, as do the interrupt bits other than ``COMMIT``,
``FAULT`` and ``TEMP_HOLD``, the ``irq`` line and several status fields. The
rules in the table below are checked at the ports by the ``agree_`` tests in
``dv/tests/gd_agree_tests.sv``. Each test works out its expected values from
the specification, and a test whose rule depends on the observation inputs
also runs in the two-input build (``_obs2``). Every test ran on seeds 1 to 3
with ``make test``. Rules that the README lists under known issues are not
repeated here.

.. list-table::
   :header-rows: 1

   * - Rule
     - Section
     - Model
     - Test
     - Result
   * - ``IRQ_STATUS.SWAP`` is set at a swap and ``ROLLBACK`` at a rollback,
       and ``irq`` is high while an enabled bit is set
     - Registers
     - not modeled
     - ``agree_irq_bank``
     - passes
   * - ``CH_STATUS.DPD_LIVE`` is set while the working ``DPD_EN`` is high and
       the active bank is valid
     - Actuator arithmetic, Registers
     - not modeled
     - ``agree_irq_bank``
     - passes
   * - a build that starts while the shadow is ready counts the replaced
       result as superseded (``RESULT`` 7), for an init or an image alike,
       and ``SHADOW_VALID`` is set while the shadow is ready
     - LUT banks
     - ``RESULT`` not modeled, ``SHADOW_VALID`` compared only while the
       shadow is empty
     - ``agree_result_replaced``
     - passes
   * - ``OVR_LIMIT`` overranged aborts in a row fault the chain, also across
       a renewal, the fault sets ``IRQ_STATUS.FAULT`` and the chain's
       ``FAULT_LO`` bit, and the chain is not picked until ``CLEAR_FAULT``
     - Capture, Scheduling
     - the fault reported to the model, then ``FAULT_LO``,
       ``IRQ_STATUS.FAULT`` and ``CH_STATUS`` compared with it while the
       chain is faulted and not muted, and after ``CLEAR_FAULT``
     - ``agree_overrange_fault``, ``_obs2``
     - passes
   * - an abort of another cause restarts the overrange count, and every
       third abort in a row is a renewal
     - Capture, Scheduling
     - outside the model
     - ``agree_overrange_restart``, ``_obs2``
     - passes, fault at the seventh abort
   * - ``CH_OBS`` counts aborts and completed observations and is cleared
       by a write of any value
     - Registers
     - not modeled, the write is accepted
     - ``agree_overrange_fault``, ``_obs2``
     - passes
   * - a capture aborts when a commit boundary enters the actuator and when
       the chain's roles change, and not at a boundary that applies nothing
     - Capture
     - outside the model
     - ``agree_capture_aborts``, ``_obs2``
     - passes
   * - the verdict on the capture after a swap compares the error code with
       the stored code under ``GUARD_MARGIN``, exactly, and a failure keeps
       the stored code and shows ``RESULT`` 6 with the rollback pending
     - Guard verdict
     - outside the model
     - ``agree_capture_aborts``, ``_obs2``
     - passes, the verdict on the random image failed on seeds 1 to 3
       (codes 0xf40b to 0xf9ea against 0x1d5c to 0x4385 stored)
   * - the exported observation samples are consecutive samples of
       ``s_obs_data``, and ``CH_ERR`` shows ``E`` of the exported capture at
       the lag of the largest correlation, or less
     - Capture, Alignment
     - outside the model
     - ``agree_error_metric``, ``_obs2``
     - passes, on chains 0 and 1 (input 0 in the two-input build)
   * - chains never observed are picked in index order, and then the chain
       with the oldest observation first
     - Scheduling
     - outside the model
     - ``agree_pick_order``, ``_obs2``
     - passes
   * - a capture export stops after ``DMA_LEN`` bytes or after the trailer,
       the trailer of a buffer that has held no capture is zero, and image
       loads, metrics exports and table exports ignore ``DMA_LEN``
     - DMA
     - outside the model, apart from the refusal of a ``DMA_CMD`` kind
     - ``agree_dma_lengths``, ``_obs2``
     - passes
   * - the builder's queue holds four inits of any chains, an ``INIT``
       written while four wait is refused with ``PSLVERR`` and queues
       nothing, an init leaves the queue when its build starts, the inits
       are built in order, and two inits of one chain take two places, the
       second replacing the first with ``RESULT`` 7 and one swap
     - Registers, LUT banks
     - not modeled, the model follows the design's answer to ``INIT`` and
       keeps one build per chain
     - ``agree_init_queue``, ``_obs2``
     - passes, with 8 chains

``agree_error_metric`` forms the exact sums of the exported capture at the
integer lag (-64 to +63) whose correlation with the actuator output is
largest, and codes them with the model's ``gd_model_error_code``. The design
refines a fractional delay around that lag, which the test does not follow,
so the value of ``CH_ERR`` may read up to 1/256 above the value of that code
and any amount below it. On seeds 1 to 3 the export gave 0x0000 (``D = 0``)
and ``CH_ERR`` read 0x3005 to 0x4305 (1.5e-8 to 8.2e-8), the error of the
delay estimate and of the interpolation on an exact copy.

``agree_init_queue`` keeps the builder busy with an image load and takes a
chain's ``CH_STATUS.SHADOW`` reading building as the start of its job. The
specification gives neither the state of ``SHADOW`` while an init waits nor
the delay between the end of one build and the start of the next, and in the
runs a waiting init left ``SHADOW`` empty. It also gives no ``RESULT`` for an
init whose build replaces nothing, so the test only checks that such a chain
does not read superseded. The two builds of a chain queued twice follow each
other with the shadow ready for a few cycles only, so the test orders the
builds by the last time each chain became ready and takes ``RESULT`` 7 as the
sign of the second build.

The model raises ``IRQ_STATUS.FAULT`` for an overrange fault when the test
reports the fault, not in the cycle of the fault, so a test that clears that
bit while the loop runs must report the fault first.

Two rules are not tested. ``IRQ_RAW`` shows the events of the
current cycle, but the cycle of each event is not given for every bit. The
specification reads two ways for a ``CH_CMD.CLEAR_FAULT`` written while a
mute's rollback waits. Guard says that the clear is ignored, and Outcome where
requests meet says that the sticky bits are cleared once the request is
accepted, refused or dropped. The model takes the first reading and keeps
the sticky bits as well.

The temperature part of the model was compared with every rule of
Temperature interpolation. No difference was found beyond the reporting
limits given above and the temperature of an image load, which the model
takes when the test reports the image rather than when the builder takes its
last coefficient.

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
the run folder. The plant testbench ``gd_plant_tb`` instantiates the design
through ``gd_tb_dut``, the wrapper of ``tb_top``, so it runs under the same
port assertions and watchdog.

Each PA also has a temperature, which the testbench sets per chain in 1/8
degree C whenever it drives a reading of that chain on ``s_temp_value``. Away
from the reference temperature of 25 degrees C the PA coefficients drift as
follows, with every rate spread by 20 % per chain and order from the run's
seed.

.. list-table:: PA drift per degree C
   :header-rows: 1

   * - Orders
     - Gain
     - Phase
     - Quadratic gain term
   * - 1
     - -0.15 %
     - 0.2 degrees
     - none
   * - 2 to 7
     - +0.5 %
     - 0.4 degrees
     - 2e-5 per degree C squared

The PA therefore compresses more when it is hot. ``scripts/plant_drift.py``
learns a set on the nominal PA in double precision with four direct-learning
steps. That set improves the ACLR by 19.4 dB at its own temperature and loses
4.7 dB of it 16 degrees C away, 7.5 dB 24 degrees C away and 12.1 dB 40
degrees C away. A chain with no temperature, or at the reference
temperature, keeps the drawn PA exactly, and the drift is drawn from a
random stream of its own, so the drift rates change none of the other
parameters that the seed draws. The drift rates
are written to ``plant.txt`` and every temperature change, with the plant
cycle from which it applies, to ``plant_temperature.txt``. The PA mirror of
the checks reads both and refuses a window in which a temperature changes.

``dv/py/ofdm.py`` makes the 100 MHz OFDM test signal (3,276 subcarriers at
30 kHz, QPSK, 16QAM and 64QAM per resource block, -15 dBFS) at test time.
``scripts/design_pulse.py`` designs the cancellation pulse in
``dv/tests/cases/pulse_ofdm100.hex``, and with ``--subcarriers 1272`` the
40 MHz prototype in ``dv/tests/cases/pulse_nr40.hex``. ``dv/py/check_cfr.py`` computes the
0.01 % CCDF peak-to-average ratio and the EVM against the uncut signal.

With ``--signal nr40x2`` the generator makes two 40 MHz carriers (106
resource blocks, 1,272 subcarriers) centred at -60 and +60 MHz with equal
power, the first with 64QAM and 256QAM and the second with QPSK and 16QAM,
so the first is the protected carrier. ``cfr_carriers`` runs it through both
stages with the two carriers enabled at those offsets, the 40 MHz prototype
in both pulse tables, stage weights of 0x2aab and 0x5555 (1/3 and 2/3, so the
first carrier gets a quarter of the second one's noise power), thresholds
8.6 and 8.0 dB and the clip level 7.4 dB above the rms of the signal.
``dv/py/check_cfr_carriers.py`` measures, on every chain, the figures below
and reports the worst. The EVM of a carrier is taken over its own
subcarriers. The EVM ratio that the weights give is the ratio of the rms
weights over both stages, 6.02 dB here. The gap noise is the mean power of
``y - x`` per subcarrier between the carriers, 2 MHz inside their occupied
edges, against that over the occupied subcarriers of both.

.. list-table:: Two-carrier targets
   :header-rows: 1

   * - Figure
     - Target
   * - 0.01 % CCDF peak-to-average ratio
     - 7.5 dB or less
   * - EVM of the protected carrier
     - 2 % or less
   * - EVM of the other carrier
     - 4 % or less
   * - EVM ratio, second to first
     - within 1 dB of the ratio the weights give
   * - noise in the gap against the carriers
     - 15 dB or more below

``dv/py/check_loop.py`` computes the ACLR at the modeled PA output, exports
every capture through the DMA, solves each update again in double precision
with the 40-column basis and the Tikhonov term of ``SOLVE_CTRL.TIKH``, and
reproduces every dumped PA output from the plant parameters to 1e-9 before it
reports a figure. The solution in double precision serves as the
floating-point model of alignment and solver. The reference adds each of its
steps to a coefficient set of its own that starts from the identity set of
the init. It does not take the set in use from the capture, because a set
identified from 3,840 samples is loose in the weak directions of the basis.
Taken that way, the reference differed from the hardware by 1.2 dB on chain
2 of ``loop_obs1`` seed 8, against 0.0 dB with its own set. The Gram matrix of the OFDM
signal is badly conditioned, so a plain least-squares solution differs from
the regularized one in its weak directions and can miss the hardware's ACLR by
more than 1 dB.

The basis takes the clip hits, the envelope limit and the neighbor liveness
from the export trailer. The check fails when the exported actuator inputs
and clip hits differ from a bit-exact clipper model applied to the plain
inputs, or when the trailer names another chain, an aborted capture, another
liveness or another envelope limit. The loop tests leave the CFR thresholds
at their reset values, so the pulse stages leave every sample unchanged and
the clipper model is exact. The alignment follows the specification's aligner
(the lag of the largest ``|R|^2``, a parabola through it and its two
neighbors, and 8-tap Lagrange interpolation), because with the clipper on the
figure moves by about 1 dB per 0.01 sample of delay. With the clipper on, the
figure is the ACLR of the PA output less its least-squares fit by a 7-tap
linear filter of the clipped actuator input, because no DPD removes the
clipper's own regrowth.

The reference applies the steps that the specification prescribes for the
update count, a full step while the count of the active set is below
``SOLVE_CTRL.ACQ`` and ``mu`` after that, so with the reset value the first
two updates after the init are full. A loop test passes when the ACLR of
every chain is 15 dB or more below its bypass figure, lies within 1 dB of the
NumPy figure, and no capture of the run was aborted. The loop tests are listed
in section Tests.

The loop cases (``+TEST=loop_case +CASE=name``) run on the same plant and
check the outcome at the ports and in the registers. Only ``mute`` exports a
capture. The test can scale the input of a chain and the gain of the
receivers while it runs.

.. list-table:: Loop cases
   :header-rows: 1

   * - Case
     - Stimulus
     - Expected
   * - ``uplink``
     - ``dl_gate`` falls inside a capture
     - the switch opens, one abort, the same chain is picked next and
       later updated
   * - ``disable``
     - a commit disables the chain inside its capture
     - one abort, the chain is not picked while disabled, updated after it
       is enabled again
   * - ``mute``
     - the power guard mutes neighbor A inside a capture, and the neighbor
       stays muted
     - one abort, then an update from a capture with the neighbor muted
       throughout, whose set leaves the neighbor A terms at zero
       (``dv/py/check_mute.py`` identifies the set from the next capture)
   * - ``low_drive``, ``rank``
     - the chain's input at -33 dBFS, and at -45 dBFS with
       ``SOLVE_MIN_DRIVE`` zero, where the LUT index stays 0 and orders 2 and
       3 of branch 0 are proportional
     - no swap, ``RESULT`` low drive or rank, and rank alone in the second
       case, ``IRQ_STATUS.WITHHELD``
   * - ``bound``
     - ``SOLVE_COEF_BOUND`` of 0.5
     - no swap, ``RESULT`` bound, updates resume when the bound is restored
   * - ``single``
     - one adapting chain
     - every pick after the first finds the update of the previous one
       swapped in
   * - ``rollback_solve``
     - ``CH_CMD.ROLLBACK`` 1,000 cycles after a completed capture, while the
       solve runs
     - accepted, last-good becomes active, nothing is swapped in before a
       capture after the rollback
   * - ``init``, ``env_shift``
     - an init after two updates, and a commit that changes ``ENV_SHIFT``
       followed by an init
     - the identity set is not on probation, its first observation updates
       and no rollback follows
   * - ``overrange``
     - an image of gain 2 swapped in on probation, with the receiver gain
       raised threefold until the third abort (the PA compresses, so the
       image alone lifts the peaks by only about 40 %)
     - rollback at the renewal after three aborts on overrange,
       ``CH_STATUS.RENEWED`` and ``IRQ_STATUS.RENEWED``, not faulted
   * - ``starved``
     - ``dl_gate`` cut inside every capture of chain 0
     - every other chain picked within ``(1 + T) * N + ceil(N / R)`` picks of
       becoming eligible, chain 0 renewed
   * - ``recheck``
     - chain 1 on probation after two updates, its next pick given an
       ``OBS_SETTLE`` of 60,000, and ``GUARD_MARGIN`` of zero written and read
       back inside that settle, kept until the verdict, which a ``MARGIN``
       of 0 fails whatever ``E`` reads (``RESULT`` 6)
     - one rollback, the chain is off probation, no pick of another chain on
       its input starts between the rollback and the chain's next pick, and
       that observation leads to an update
   * - ``revisit``
     - every chain adapting for three updates
     - every measured pick time of an input no longer than the
       specification's ``t_obs`` for the variant, or with two inputs its
       ``t_obs1 + t_solve`` for a pick that starts near a capture end of the
       other input, picks and cycles between updates within the bounds that
       the specification computes from those times, the bound with a failed
       verdict for an interval in which ``CH_UPDATES`` counted a rollback,
       every other interval within the requirements' revisit target, and a
       plant window of 8,192 cycles before and after the rollback of every
       failed verdict. With
       ``+PLANT_VERDICT=c`` an identity image is loaded on chain ``c`` once
       its first update has been judged and any update then in flight has
       been swapped in, the case runs until the rollback of that set and the
       update after its recheck, and the chain's interval with the failed
       verdict is printed beside its bound and the target
   * - ``bad_images``
     - chain 1 after two updates, with its updates then withheld, gets three
       images made from its own set, read back by ``CH_CMD.SAVE`` and a
       table export: every coefficient scaled by 1 dB, turned by 10 degrees,
       and the third order of the main branch scaled by 1.5, at the reset
       ``GUARD_MARGIN``
     - each on probation after its swap and rolled back after exactly one
       completed observation, three failed verdicts, and in
       ``check_verdicts.py`` a lower ACLR for every set restored than for
       the set rolled back. On seed 1 with one input the sets lost 14.8 dB
       (gain), 0.25 dB (phase) and 15.5 dB (order) of ACLR and their codes
       read 7.8 to 8.5 times the stored code

Eligibility is taken from ``CH_STATUS.IN_FLIGHT``, polled about every 1,000
cycles, so a pick count can be low by the picks of one poll interval.
In ``recheck`` the verdict and the rollback are polled every 200 cycles. No
flagged or forced pick is made before the one it checks, so the share rule
leaves the recheck free to take the next pick. The margin is written once no
other chain of the input is in flight on probation, which the long settle
allows for (an alignment takes well under 60,000 cycles), and the read-back
must find the switch still on the chain. No other verdict on the input can then
meet the zero margin, and the outcome does not depend on the order of the
polls, which differs between the simulator and Verilator. The settle returns
to 1,024 when the capture ends. With two inputs a chain of the other input
can fail too, which does not matter, because each input keeps its own share
count.

In ``revisit`` a pick time of an input is the time from the end of one
capture to the end of the next on that input, counted only where the later
capture waited for the capture buffer (its switch stayed on more than 16
cycles past settle, ``OBS_CDELAY`` and capture). That time is set by the
alignment and solve of the earlier pick. A pick that comes late because every
chain of the input is in flight adds idle time, which is not part of
``t_obs``, and its capture is counted only if it still waits for the buffer.
With one input every pick time is checked against ``t_obs``. With two inputs
a pick whose earlier capture end lies less than ``t_obs1 - t_solve`` from a
capture end of the other input is checked against ``t_obs1 + t_solve`` and
reported apart, and every other pick against ``2 * t_solve``. A capture end
of the other input counts there only when its switch stayed on for settle,
``OBS_CDELAY`` and capture, so an abort does not widen the allowance. The
check fails when no capture of an input waited outside such picks. The bounds
take ``t_abort`` as ``OBS_SETTLE + OBS_CDELAY + 4096`` at the test's settings
and the test's slot period. With two inputs they leave out the retries, as
the specification does, and add ``t_obs1 - t_solve`` once, or twice with a
failed verdict. A failed verdict of another chain adds nothing to a chain's
bound here, which keeps the check stricter than the specification. An
interval between updates is measured between the polls that saw the two
swaps, so it can read long by up to one poll interval (about 1,100 cycles at
4 chains and 1,800 at 64). That interval is added to the bounds of the specification but
not to the requirements' target. The case ends 5,000 cycles after the
scheduler is turned off, so that the polls see the last swaps.

An image loaded while the chain's update is in flight is built before that
update, and the update then replaces it when both finish before the same
boundary (Outcome where requests meet). With the full slot this happens, so
the planted image waits for the update to be swapped in. At 64 chains the
chain is then not picked again before the image swaps.

In the loop tests, ``revisit`` and ``bad_images`` a poll that finds a failed
verdict (``RESULT`` 6 newly read, or read again with a rollback pending that
no earlier failed verdict of the chain showed) reads ``CH_ERR`` and dumps a
plant window while the new set is still on air (``verdict_n_new``), then
another one 1,000 cycles after the rollback has been counted
(``verdict_n_old``). The loop tests and ``bad_images`` hold the strobes for
the first window, so the rollback lands after it, while ``revisit`` leaves
them running to keep its intervals. The events log the swap and rollback
counts around each window, so a window that a boundary crossed can be told.
For every failed verdict ``dv/py/check_verdicts.py RUN_FOLDER`` identifies
the two sets from the DAC samples of their windows, puts each on the PA of
the first window with the other chains as dumped, and reports the ACLR and
the error metric ``E`` of both, ``E`` of the last-good set on the PA at the
capture before (where its stored metric was measured), the values of the
stored and the new code, and the largest ratio of ``E`` of the new set to
``E`` of the last-good set with the drift gain swept over its full range. It
reads the events with the parser of ``check_loop.py``. It runs after the
loop tests and ``bad_images``, and fails the run when a verdict rolled back a
set with a lower ACLR than the set it restored, when a set is not identified,
or when the windows do not separate the two sets.

``scripts/guard_margin.py`` derives the ``GUARD_MARGIN`` that the plant's
drift needs. It learns a set in double precision with four full steps on a
chain's PA at one drift gain and takes ``E`` at every other gain of the drift's
range, with the receiver noise as a floor. The drift's phase turns the whole
PA input and output, which the aligner's gain takes out, so only the gain
counts. A round of picks at 64 chains takes longer than half the shortest
drift period, so the full swing of the gain (1 +- 0.0116) can fall between
two observations of a chain. Over that swing ``E`` at the verdict is at most
1.17 times the stored ``E`` on the 64 PAs of seed 1
(``scripts/guard_margin.py --plant`` with the ``plant.txt`` of
``loop_n64_revisit_obs2``), so a margin of 1.17 would do on exact values.
The error code of ``CH_ERR`` carries 12 significant bits from the exact sums,
so ``MARGIN`` is a ratio at every level of ``E``, and the reset value of 1.5
covers the drift's 1.17 and twice the relative error of the code. The verdict
tests (``bad_images``, the loop tests under ``check_verdicts.py`` and the
planted verdict of ``revisit``) run at the reset value.

The other 64-chain tests of ``dv/tests/loop_n64.list`` set a margin of 2.0
with ``+GUARD_MARGIN=80``, which ``loop_test`` writes after ``SOLVE_CTRL``.
They have not been run at 64 chains with the reset value. At convergence the
error code of the 4-chain loop tests reads 6.0e-6 to 1.6e-5 with one input
and 5.6e-6 to 8.0e-6 with two (``make test``, ``loop_obs1``, ``loop_obs2``).

``dv/tests/loop_n64.list`` holds the loop and ``revisit`` at 64 chains with the
full slot, and ``revisit`` once more on each build with a failed verdict
planted on chain 37 (``+PLANT_VERDICT=37``) at the reset ``GUARD_MARGIN``. It takes hours and is run outside CI (``make loop64``). The loop
tests write ``CH_CMD.INIT`` in groups of four chains and wait for each group's
shadow to be ready before the next, because the builder's init queue holds
four and refuses a fifth (``top_dpd_init_n8``).

Envelope range of the loop tests
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The loop tests set ``CH_ENV.ENV_SHIFT`` to 2, the value that the
specification (Actuator arithmetic, LUT address) gives for the uncut
-15 dBFS OFDM signal, and ``loop_obs1_cfr_clip`` sets 3 for its clip level
of 11,500. With ``ENV_SHIFT`` 3 the LUT ends at 0.5 of full scale, below the
peaks of the uncut signal, and with 2 it ends at 0.71 of full scale. With
``ENV_SHIFT`` 3, chain 2 of seeds 4 and 8
improved by only 12.1 and 14.1 dB in ``loop_obs1`` (``make loop-seeds`` on
commit 50a39b9), and the NumPy solution agreed within 0.1 dB.
``loop_obs1_shift0`` of ``make loop-seeds`` runs ``loop_obs1`` with the reset value 0 on seeds 1, 4 and 8,
where every chain improved by 17.7 to 21.4 dB, within 0.1 dB of NumPy.

The table gives the improvement after two full updates in double precision
under other settings, computed by ``scripts/loop_study.py`` from the run
folders of ``loop_obs1`` seeds 4 and 8 of ``make loop-seeds``. The first
update solves the exported capture of the identity set, which is the same
under every setting. Each later update solves a capture that the PA mirror
makes at the sample indices of the run's own capture, with the receiver gain
and noise of the plant. The first row is within 0.5 dB of the run's figures
on chain 2, and 1.1 to 3.8 dB below them on the other chains, whose aligned
observations the made captures match less well. The table therefore compares
the settings with each other. In the first capture of chain 2 the top LUT entry held 2 of the 3,840
samples in both seeds with ``ENV_SHIFT`` 3, and none with 2.

.. list-table:: Improvement over bypass in double precision, dB
   :header-rows: 1

   * - Setting
     - Seed 4, chain 2
     - Seed 8, chain 2
     - Lowest other chain
   * - ``ENV_SHIFT`` 3, ``maxdiag * 2^-16`` (the runs above)
     - 11.6
     - 13.8
     - 17.0
   * - ``maxdiag * 2^-12``, ``2^-20``, ``2^-24``, ``2^-28``
     - 11.7 to 11.8
     - 14.0 to 14.1
     - 16.8 to 17.1
   * - ``G_jj * 2^-8``
     - 11.2
     - 12.9
     - 16.3
   * - ``G_jj * 2^-10``, ``2^-12``, ``2^-16``, ``2^-20``
     - 11.5 to 11.7
     - 13.5 to 14.1
     - 16.8 to 16.9
   * - neighbor columns given to orders 6 and 7 of taps 1 and 2 and to
       two lagged envelopes
     - 7.8
     - 10.7
     - 14.0
   * - orders 1 to 7 on all four taps, lagged envelopes of order 3 only
     - 11.8
     - 13.9
     - 17.0
   * - gain ``G`` of the first update kept for the second
     - 11.5
     - 13.9
     - 17.1
   * - gain ``G`` from the samples below the rms
     - 11.4
     - 13.5
     - 16.1
   * - window of 16,128 samples in captures of 16,384
     - 12.2
     - 15.2
     - 17.7
   * - six updates
     - 12.0
     - 14.3
     - 18.5
   * - ``ENV_SHIFT`` 2
     - 21.1
     - 20.2
     - 20.0
   * - ``ENV_SHIFT`` 1
     - 22.3
     - 20.1
     - 19.8
   * - ``ENV_SHIFT`` 0
     - 21.2
     - 18.5
     - 18.6
   * - ``ENV_SHIFT`` 2, ``G_jj * 2^-10``
     - 19.2
     - 16.7
     - 20.0
   * - ``ENV_SHIFT`` 2, ``G_jj * 2^-12``
     - 21.8
     - 19.6
     - 20.1
   * - ``ENV_SHIFT`` 2, six updates
     - 26.3
     - 22.1
     - 25.3

With ``ENV_SHIFT`` 3 no Tikhonov term, sharing of the columns or gain
normalization brings chain 2 to 15 dB, more updates leave it where it was,
and a window four times as long lifts seed 8 just past the target but leaves
seed 4 at 12.2 dB. In double precision on these two seeds, every shift that
keeps the peaks inside the LUT meets the target on every chain. The peaks
that the address clamps are those that the PA compresses most, and the
predistorter holds its gain on them. On the dumps of ``loop_n64_obs2``
(``make loop64``, seed 1), with the other chains left at the identity set,
the study gives chain 22 14.8 dB with ``ENV_SHIFT`` 3 and 23.3 dB with 2,
and chain 62 15.2 and 21.7 dB (``--chains 22`` and ``--chains 62``). Their
first captures held 7 and 3 samples at the top entry with ``ENV_SHIFT`` 3.

Temperature steps on the plant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The temperature tests run ``+TEST=loop_temp`` on the same plant, with the
slot strobe every 30,720 cycles as in the other loop tests, and drive each
reading to the plant and to ``s_temp_value`` together. The scoreboard
compares every ``CH_TEMP`` and ``CH_TSTAT`` read, ``CH_CMD.SAVE``, the table
loads and ``IRQ_STATUS.TEMP_HOLD`` with the model. While the loop runs, the
test reads ``CH_UPDATES`` of every chain every 500 cycles and hands each swap
(an update) and rollback to the model, which applies it then. When the loop
stops, the judged bits follow, and from then on ``T_SET`` is compared. Before
the step the table of every chain is exported and its valid points and its
active set, the set saved last, are handed to the model, so the model
computes the step and its bound check from the design's sets. The test
reports each step once its shadow is ready.

``loop_temp`` (``+CASE=step``) uses the reset grid, on which 8 and 40
degrees C are points 3 and 5, and ``SOLVE_CTRL.ACQ`` of 4, so that the
adaptation at the second temperature also takes full steps. The points are
32 degrees C apart, because at 16 degrees C the step's gain over the replaced
set was within the scatter of the adapted sets (about 1 dB) on one chain of
four. ``GUARD_MARGIN`` is at its widest, because the guard is not under test
and the first verdict after a temperature move could otherwise roll back.

#. At 8 degrees C every chain adapts from the identity set for two sweeps.
   One more observation with ``SOLVE_MIN_DRIVE`` at 0xffffffff judges the
   active set without replacing it, and ``CH_CMD.SAVE`` copies it into point
   3. A window of PA outputs is dumped (``loop_first``).
#. At 40 degrees C the chains adapt for two more sweeps, are judged in the
   same way, save into point 5 and show ``CH_TEMP.T_SET`` of 40 degrees C
   (``loop_second``).
#. With the strobe held, a commit clears ``ADAPT_EN`` and sets ``TEMP_EN``.
   No chain may then be due. The readings move to 26 degrees C, and every
   chain must build a delta step into its shadow (``CH_TSTAT.STEP_STARTED``,
   shadow ready). The window ``loop_replaced`` takes the sets learned at 40
   degrees C on the PA at 26 degrees C, and the strobe then swaps the steps in.
#. Every chain must show one more swap, ``STEP_RESULT`` 1 with the step
   bits clear, and ``T`` and ``T_SET`` of 26 degrees C. The window
   ``loop_step`` is dumped.
#. With updates withheld, the chains adapt one at a time for one capture
   each, which is exported. One chain at a time keeps an export that waits
   for the other input's export from finding its buffer overwritten.

Both step windows must lie within one bank generation of every chain, so
``BANK_GEN`` is read before and after each. ``dv/py/check_loop_temp.py``
checks every window against the PA mirror at its temperature and reports the
ACLR of each saved set at its own temperature, of the first set at 40
degrees C, of the replaced and the stepped set at 26 degrees C, of the table
set ``c(T)`` of the two saved sets, and of the NumPy solution at 26 degrees C
(the stepped set plus a full least-squares step from the capture after the
step, computed as in ``check_loop.py``). The test passes when every chain
stepped, each window came from one generation and the stepped set has a lower
ACLR at 26 degrees C than the set it replaced. The other figures are reported
and are not targets of the requirements.

``loop_case_revisit_temp`` and ``loop_case_revisit_temp_obs2``
(``+CASE=revisit``) load the identity set into points 3 and 4 of every chain
by table loads, set ``TEMP_EN`` with ``ADAPT_EN`` and run the ``revisit``
case while the reading of one chain moves by up to 2 degrees C every 1,000
to 2,000 cycles, between 16 and 32 degrees C. ``GUARD_MARGIN`` is at its
widest, because the PAs follow the readings and a failed verdict would cost
an update that the revisit bound does not allow for. ``CH_TSTAT`` and
``CH_TEMP`` of every chain are read about every 700 cycles. ``DUE``, ``STEP_QUEUED`` and ``STEP_STARTED`` must never be set on
these adapting chains, ``CH_TEMP.T`` must follow the last reading, and the
revisit bounds of ``revisit`` must hold. The scoreboard also compares these
reads and the table loads with the model, all but ``T_SET``, which the model
does not follow while the loop runs. ``loop_case_revisit_temp_wide``
(``+TEST=loop_temp_wide``) runs the same case with readings moving by up to
4 degrees C between 8 and 40 degrees C and ``GUARD_MARGIN`` at its reset
value.

Tests
-----

All top-level tests build with 4 chains and one observation input unless the
table says otherwise, and a test whose name ends in ``_obs2`` builds with two
observation inputs. The ``_obs2`` builds of the ``sched_force`` tests have 8
chains, so that each input serves four. Every test compares every output sample and checks every
APB response, except that ``top_meet_image_init`` and ``top_meet_update_image``
stop comparing the output where the model cannot tell which of two requests
came first or cannot follow an update. ``temp_adapt`` and ``temp_meet`` stop
comparing it while a strobe may swap an init that is still building, and
resume after one more boundary that brings the model to the same roles. The datapath tests end by comparing
``CH_CLIP``, ``CH_SAT``, ``CH_OVF`` and ``CH_UPDATES`` of every chain with the
model after the traffic has drained, and measure the latency of every chain
with one marker per chain after a silence, spaced so that a neighbor's marker
cannot be taken for the chain's own.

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
   * - ``top_dpd_init_n8``
     - ``top_dpd_init`` built with 8 chains, so the burst of inits fills the
       builder's queue and the refused writes are repeated
     - every init answered OKAY is built, ``PSLVERR`` when the queue is full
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
       during an image load, with an APB write whose setup or access phase
       falls in the first cycle of reset and read data, a write response and
       every ready offered by the memory in that cycle, each reset followed
       by an APB access whose setup is in the first cycle after reset
     - handshake outputs low in every reset cycle and until the registers
       leave reset, outputs zero in reset, pipeline empty after reset,
       registers at reset values, the write offered in reset without effect,
       first access completed ``GD_RESET_DELAY`` + 1 cycles after its setup
   * - ``top_guard_mute``
     - strong neighbor terms, a clip limit of 3 with only chain 1 clipping,
       then a saturation limit with a gain of 2 on chain 3 and a power limit
       with a gain of 1.5 on chain 0, each set under traffic and cleared with
       the input stopped
     - mute of the output and the neighbor samples from the specified
       sample, ``CH_STATUS.MUTED``, ``IRQ_STATUS.FAULT``, ``FAULT_LO``,
       output back after ``CLEAR_FAULT``
   * - ``top_guard_probation``
     - an observation of chain 0, a swap (on probation), a mute by the clip
       limit, then ``CLEAR_FAULT``, ``CH_CMD.ROLLBACK`` and ``CLEAR_FAULT``
       again before the boundary
     - rollback at the boundary of the muting strobe, the second rollback
       refused, mute and ``RB_REFUSED`` kept by the clears written before the
       rollback took effect, both released by a later ``CLEAR_FAULT``
   * - ``top_guard_random``
     - ``top_cfr_random`` with random coefficient sets and ``DPD_EN``, the
       input at zero around every strobe, one limit per round drawn between
       the smallest and largest slot count of the chains
     - mutes by every count, ``CH_POWER``, ``FAULT_LO`` and
       ``IRQ_STATUS.FAULT`` exact
   * - ``top_rollback_boundary``
     - an observation of every chain, then eight rounds of a swap on every
       chain with ``CH_CMD.ROLLBACK`` completing 100 to 131 cycles after the
       strobe, one offset per chain and round
     - rollback before the swap, stale drop and rollback after the swap, in
       that order of the offset, with at least one stale drop
   * - ``top_random_start``
     - ``top_bypass_datapath`` from a random initial state of ``gd_top``
       with a reset of one cycle
     - reset clears every state that reaches a port
   * - ``top_full_array``
     - two rounds of ``top_cfr_random`` with 64 chains
     - every chain of the shipped size bit-exact
   * - ``top_meet_commands``
     - two to four commands in one ``CH_CMD`` write on every chain (init,
       rollback, force and clear fault), first with last-good invalid, then
       with a judged last-good, with a rollback already accepted and with a
       ready shadow
     - service order init, rollback, force, clear fault, a refusal of the same
       write cleared by its clear, the init's build cancelled by the
       rollback, a second rollback refused
   * - ``top_meet_clear_rollback``
     - last-good invalid on every chain, ``CH_CMD.ROLLBACK`` and
       ``CLEAR_FAULT`` in one write, and a second ``CH_CMD.ROLLBACK``
       completing 2 to 5 cycles before or after it (two writes complete at
       least two cycles apart)
     - the clear waits for the refusal of its own write, clears it and any
       earlier refusal, and leaves ``RB_REFUSED`` set by a later rollback
   * - ``top_meet_image_init``
     - an image load and ``CH_CMD.INIT`` for one chain, each arriving while
       the other builds or is ready, then an init completing from 12 cycles
       before to 40 cycles after the last image beat
     - the later request's set swapped in, told apart by the output gain of
       a marker (identity or one half)
   * - ``top_meet_update_image``
     - an adaptive update of chain 0 ready in the shadow and then an image
       load, and the image ready and then the update
     - the later build swapped in, ``RESULT`` superseded for the replaced
       update
   * - ``top_meet_guard_rollback``
     - every chain on probation and clipping with a clip limit of 3, so one
       strobe mutes them all and requests their rollbacks, with
       ``CH_CMD.ROLLBACK`` completing from 4 cycles before to 27 cycles after
       that strobe, one offset per chain and round
     - one rollback either way, a software request in another cycle than the
       guard's refused as a second one, mute held until the rollback
   * - ``top_meet_judge_boundary``
     - captures of chain 0 with its updates withheld and an init's build
       ready, and a strobe placed so that the boundary read of the swap falls
       from 7,900 cycles before to 24 cycles after the judge of the capture's
       verdict
     - judged before the swap, judge dropped with ``CH_STATUS.STALE``, or
       capture discarded with ``RESULT`` stale capture, and the new active
       bank never judged by the old verdict
   * - ``top_meet_export``
     - capture exports of input 0, one with the bus stalled for 12,000 cycles
       while the next capture waits for the buffer, and an export naming
       input 1 in the one-input build
     - exported samples equal to the output history of the captured chain,
       the waiting capture started only after the export ended, input 1
       exported as input 0
   * - ``top_dma_errors``
     - three rounds of image loads crossing a 4 KiB boundary with SLVERR or
       DECERR on a random beat (alone and followed by a clean image), capture
       and metrics exports with an error response on a random beat, and clean
       exports, with random ready, latency and stalls on every channel
     - every burst completed and nothing left in flight,
       ``DMA_STATUS.ERROR``, ``IRQ_STATUS.DMA_ERROR``, a bad image changes
       nothing and the next one builds, metrics export equal to the registers
   * - ``top_dma_reset``
     - six resets of 1 to 6 cycles with read bursts of an image load or write
       bursts of a capture export outstanding, and an APB write offered in
       the reset
     - no AXI transfer after reset, ``DMA_STATUS`` and ``IRQ_STATUS`` zero,
       first access completed ``GD_RESET_DELAY`` + 1 cycles after its setup,
       a clean image and metrics export after each reset
   * - ``top_reset_one_cycle``, ``top_reset_one_cycle_obs2``
     - two resets of exactly one cycle under peaky traffic, each with a
       capture running on every input (one chain of each input adapting,
       never its first), read bursts of an image load outstanding, a
       ``COMMIT`` whose strobe falls from 3 cycles before the reset to 2
       after it, and an APB write whose access phase (first reset) or setup
       (second reset) falls in the reset cycle, then a read of ``ID`` set up
       in the first cycle after the reset
     - the read completed ``GD_RESET_DELAY`` + 1 cycles after its setup, every
       switch enable falling in cycle 3 and not rising again, no AXI transfer
       from the reset cycle on and none owed, registers at reset values, the
       write offered in reset without effect, latency 96 after the reset, no
       checker firing
   * - ``top_reset_muted``, ``top_reset_muted_obs2``
     - ``GUARD_PWR_LIMIT`` 0 and peaky traffic on every chain, two strobes so
       that every chain is muted, then a reset of 1, 2 and 3 cycles, each
       preceded by muting every chain again
     - ``CH_STATUS.MUTED`` set on every chain before each reset, ``MUTED``
       and ``FAULTED`` clear after it, status as the model gives, no checker
       firing
   * - ``top_reset_apb_access``, ``top_reset_apb_access_obs2``
     - a read of ``CH_STATUS`` of a random chain set up in cycle ``s`` and a
       reset from cycle ``s + 1`` to ``s + 8`` (every cycle before the read is
       answered), a read of ``ID`` set up in cycle ``s`` and a reset from
       ``s + 1``, each for 1 and 2 cycles, with ``PSEL`` and ``PENABLE``
       dropped in the first reset cycle, then the same read set up in the
       first cycle after the reset
     - no ``PREADY`` before the reset, the read after it completed
       ``GD_RESET_DELAY`` + 1 cycles after its setup (``ID``) or within 8
       cycles of the start at cycle R+2 (``CH_STATUS``), status as the model
       gives, no checker firing
   * - ``top_reset_leak``, ``top_reset_leak_obs2``
     - six resets, two each of 1, 2 and 3 cycles in random order, at random
       points of peaky traffic near -15 dBFS on every chain, with the CFR on
       every chain at ``CLIP_LEVEL`` 9000, strobes every 700 to 1,500 cycles
       that go on through the reset, and the APB idle. In turn a round leaves
       a pulse synthesis running (``CFR_SHAPE.EN`` written 1 to 250 cycles
       before), ``CH_CMD.INIT`` written on every chain, a metrics export with
       write bursts outstanding, or nothing. A read of ``COMMIT_STATUS``, a
       ``CH_STATUS``, ``DMA_STATUS`` or ``ID`` is set up in cycle R.
       Temperature readings of chains 0 to 3 arrive in the reset cycle and in
       cycles R, R+1 and R+2.
     - no handshake output high from the reset cycle to R+2, and
       ``m_tx_data``, ``m_obs_en`` and ``irq`` at reset values from cycle 3.
       The read returns the reset value, and a global register completes in
       cycle R+3. Only the reading of cycle R+2 is kept in ``CH_TEMP``, and
       ``FAULT_LO`` reads 0. ``CH_POWER`` of the first slot after the reset
       equals the model and the power of ``m_tx_data`` from cycle R+98 to
       the strobe, with ``CH_CANCEL1`` and ``CH_CANCEL2`` zero. The same
       registers match the model for a full slot after the CFR is committed
       again. No AXI transfer after the reset, counters and ``CH_STATUS``
       equal to the model, ``CFR_SHAPE`` and ``DMA_STATUS`` zero, latency
       96, and the interrupted init (with the strobes held) or export runs
       through afterwards
   * - ``top_reset_temp_step``
     - three resets of 1, 2 and 3 cycles in random order, each 0 to 400
       cycles after readings have made every chain due for an absolute
       temperature step (``TEMP_EN`` set, points 1 and 3 loaded, identity
       sets swapped in), with a ``CH_TSTAT`` read set up in cycle R
     - the read starts in cycle R+2 and returns 0 within 8 wait states, every
       ``CH_TEMP`` and ``CH_TSTAT`` at reset values, ``CH_STATUS`` and
       ``CH_TEMP`` equal to the model, ``TEMP_GRID``, ``DMA_STATUS`` and
       ``IRQ_STATUS`` at reset values, nothing left on the bus, and after
       the last reset the same steps built, swapped in and the counters equal
       to the model
   * - ``top_obs2_capture``
     - two observation inputs, both scheduling with a settle time of 64
       cycles for 200,000 cycles, then an export of each input just after
       one of its captures ends
     - each input picks only its own half of the chains, captures of both
       inputs overlap, a capture that ended earlier leaves flight earlier,
       each export holds the capture of its own chain
   * - ``safety_settings_storm``, ``safety_settings_storm_obs2``
     - 36 rounds on judged chains with images on probation: builds and a
       rollback on random chains, random CFR settings, pulse entries and
       ``CH_CTRL`` bits, a ``COMMIT`` completing from 140 cycles before to 140
       after the strobe (the strobe cycle included), an init whose build
       starts around the boundary read, ``CH_ENV`` changes with DPD off, a
       clip mute held over several rounds, and ``s_tx_valid`` gaps in a
       quarter of the rounds
     - every output sample and ``CH_STATUS`` of every chain after each
       boundary, commits at every offset near the strobe
   * - ``safety_storm_gapless``, ``safety_storm_gapless_obs2``
     - ``safety_settings_storm`` with ``s_tx_valid`` held high and the silent
       stretches sent as valid zero samples
     - the settings checks without samples of invalid cycles
   * - ``safety_valid_gaps``
     - ``s_tx_valid`` low for 1 to 40 cycles with random data, CFR on the odd
       chains with thresholds from 0x1800 to 0x2800 and random pulses, images
       with memory, lagged-address and lagged-neighbor terms
     - zero samples of invalid cycles, with the pulse tails of nearby peaks,
       in the memory and neighbor taps of the samples after a gap
   * - ``safety_guard_rollback``, ``safety_guard_rollback_obs2``
     - a chain on probation after a swap, then in turn a noisy observation,
       overranged captures up to the renewal, and overranged captures up to
       the fault with an overrange limit of 2
     - rollback requested at that observation, renewal or fault, the shadow
       empty until the boundary, the rollback counted in ``CH_UPDATES``, and
       after the failed verdict the chain not picked before the boundary and
       picked first or second when the loop restarts
   * - ``safety_switch``, ``safety_switch_obs2``
     - every observation sample stamped with the cycle in which it is taken,
       ``dl_gate`` toggled at random (uplinks of 1 to 2,500 cycles), settle
       times of 12,000 to 16,000 cycles, capture delays up to 60, every
       completed capture exported
     - every exported sample taken in consecutive cycles with the switch on,
       on one chain, settled and with the gate high, and the capture started
       at the first such cycle unless the buffer was busy
   * - ``safety_revisit``, ``safety_revisit_obs2``
     - random gate toggles, a full-scale sample in a quarter of the captures,
       random share and overrange limits, enable masks committed, forced
       picks and random ``CLEAR_FAULT`` of faulted chains
     - the revisit bound in every wait of a chain eligible by its
       ``CH_STATUS`` polls, with at least twice as many waits checked as
       there are chains
   * - ``outcome_remute_rollback``, ``outcome_remute_rollback_obs2``
     - a chain muted by a clip limit of zero gets a set swapped in while
       muted, and the next strobe over the limit comes 2,244 cycles after the
       swap strobe with another build ready and a ``COMMIT`` 20 cycles ahead
       of it, as in the coverage run of ``safety_settings_storm_obs2`` that
       found the fault
     - rollback pending and the ready shadow dropped after that strobe, the
       roles of a rollback after its boundary
   * - ``outcome_rollback_superseded``
     - six rounds of an adaptive update of chain 0 with ``CH_CMD.ROLLBACK``
       written as soon as the shadow shows building
     - ``RESULT`` superseded in a status read from 64 cycles after the write
       (odd rounds) and in every back-to-back read from then on (even
       rounds), the first seen 49 cycles after the write
   * - ``outcome_buffer_wait``, ``outcome_buffer_wait_obs2``
     - chains 0 and 1 observed in turn with their updates withheld for low
       drive, the capture start taken from the switch fall less the span of
       the first capture
     - every capture starting within 3,900 cycles of the last status read
       that showed the previous chain in flight (3,841 seen), at least half
       of them having waited for the buffer
   * - ``outcome_stale_low_drive``, ``outcome_stale_low_drive_obs2``
     - captures of chain 0 below ``SOLVE_MIN_DRIVE`` made stale by a swap
       whose boundary read falls from 300 cycles after the capture end up to
       its verdict
     - ``RESULT`` stale capture and the new active bank unjudged every time
   * - ``outcome_capture_order``
     - two inputs, chains 0 and 2 picked in one cycle with their updates
       withheld for low drive, four rounds
     - both captures ending in one cycle, chain 0 out of flight before chain
       2 every round
   * - ``outcome_invalidate_judged``
     - a new ``ENV_SHIFT`` committed on every chain, chains 0 and 1 judged
       and 2 and 3 not, then an init on each
     - ``JUDGED`` kept by the invalidation and cleared by the swap of the
       init's set
   * - ``outcome_init_rollback``
     - ``CH_CMD.INIT`` and ``ROLLBACK`` in one write with last-good valid,
       first with the builder idle, then behind inits of the other three
       chains and with the boundary read before the init can start
     - the init dropped with ``RESULT`` superseded and the shadow empty after
       the boundary, then the init built after the rollback and swapped in
   * - ``outcome_build_rollback``, ``outcome_build_rollback_obs2``,
       ``outcome_image_rollback``, ``outcome_image_rollback_obs2``
     - ``CH_CMD.ROLLBACK`` accepted with the strobe held, then ``CH_CMD.INIT``
       or an image load for the same chain with the builder idle
     - the build dropped with ``RESULT`` superseded and the shadow empty until
       and after the boundary, the image's DMA command done without error,
       and the same request after the boundary built and swapped in
   * - ``outcome_mute_refused``, ``outcome_mute_refused_obs2``
     - a chain on probation with a software rollback pending, muted by a clip
       limit of zero, then a second strobe over the limit before the
       boundary and one after it
     - the mute's rollback refused, ``PROBATION`` clear from the request on,
       one rollback in ``CH_UPDATES`` and no further request
   * - ``outcome_mute_refused_clear``, ``outcome_mute_refused_clear_obs2``
     - the same with ``CLEAR_FAULT`` written 40 cycles after the refused
       request, again 16 cycles before the boundary that applies the
       software rollback, and once more 32 cycles after it
     - both clears before the boundary ignored, with ``MUTED`` and
       ``RB_REFUSED`` kept, and the clear after it served
   * - ``outcome_strobe_at_swap``, ``outcome_strobe_at_swap_obs2``
     - a set made ready behind a chain on probation or behind a judged
       chain, with a clip level of 0x800 and the CFR on, a strobe under the
       limits that swaps it in, and a strobe over a clip limit of zero ``d``
       cycles later. Chain 0 alone at ``d`` of 100 and 124, with a
       ``CH_CMD.ROLLBACK`` 20 cycles after the second strobe at 124. Then
       chain 0 on probation and chain 1 judged at every ``d`` from 109 to
       124. The model is compared throughout, outputs and fault bits
       included
     - roles, ``BANK_GEN``, ``CH_UPDATES``, ``PROBATION``, ``MUTED``,
       ``RB_PENDING``, ``RB_REFUSED`` and ``STALE`` for a rollback of the
       set on probation without the swap, a swap with no request, and a swap
       whose set is removed by a request on the new generation, with the
       software rollback refused. In the sweep the rollback replaces the
       swap up to ``d`` of 115, the request of chain 0 is stale from 116 to
       118, both chains are asked for their rollback on the new generation
       from 119, and the output is zero from ``t + 5``
   * - ``outcome_image_init_order``, ``outcome_image_init_order_obs2``
     - a bus with a fixed latency, so that the last image beat falls in a
       planned cycle ``c``. An init alone and an image alone, each with one
       ``CH_STATUS`` read placed near its start, the image also with its
       boundary read in ``c + 8``. Then an image load and an init of another
       chain completing in ``c + 2`` and in ``c + 3``, both ways round on
       chains 0 and 1 with a metrics export queued behind the image, and an
       image and an init of one chain at the same two offsets
     - the image shown building 3 cycles later after ``c`` than the init
       after ``w``, and 4 at the boundary read. The init built first at
       ``c + 2`` and the image at ``c + 3``, the second build never begun
       while the first runs, and the image command, its ``DMA_DONE`` and the
       export held while the init builds ahead of the image. For one chain
       the later job's set on air and ``RESULT`` superseded, with the
       outputs equal to the model told of the image in the stated order
   * - ``sched_force_waiting``, ``sched_force_waiting_obs2``
     - ``OBS_CTRL.SHARE`` of 1, ``CH_CMD.FORCE`` on a chain that has just
       been observed and waits, eligible, behind older chains
     - the next pick of its input is the forced chain
   * - ``sched_force_in_flight``, ``sched_force_in_flight_obs2``
     - ``OBS_CTRL.SHARE`` of 1, ``CH_CMD.FORCE`` while the chain's capture
       runs
     - the chain is the next pick of its input once out of flight, or the
       pick after one that rose between the last status read in flight and
       the first out of it
   * - ``sched_force_ineligible``, ``sched_force_ineligible_obs2``
     - ``OBS_CTRL.SHARE`` of 1, a chain just observed has ``ADAPT_EN``
       cleared by a commit, is forced once out of flight, and has
       ``ADAPT_EN`` set again by a commit
     - no pick of the chain while adaptation is off, the first pick of its
       input after the strobe of the second commit is the chain
   * - ``sched_force_cancel``, ``sched_force_cancel_obs2``
     - with the scheduler off, ``CH_CMD.FORCE`` on the chain picked last but
       one of its input, then two commits that keep its ``ENABLE`` set, then
       the scheduler on with ``OBS_CTRL.SHARE`` of 1. Then in the same run the
       same force on the same chain, a commit clearing its ``ENABLE`` and one
       setting it again, and the scheduler on
     - the held force makes the chain the first pick of its input, where by
       age it would be pick ``N - 1`` or ``N`` (``N`` the chains the input
       serves). The cancelled one leaves it at pick ``N - 1`` or later. With
       the force write left out, as a design that loses every force would
       behave, the first check fails on seeds 1 and 2
   * - ``sched_clear_fault_rollback``, ``sched_clear_fault_rollback_obs2``
     - a chain off probation faulted on overrange with ``OVR_LIMIT`` of 2,
       then a set swapped in on probation, a mute by the clip limit at a
       strobe and ``CH_CMD.CLEAR_FAULT`` completing 12 cycles after it
     - ``FAULTED``, ``MUTED`` and ``RB_PENDING`` after the clear,
       ``FAULTED``, ``MUTED`` and ``FAULT_LO`` after the rollback, both
       ended by a ``CLEAR_FAULT`` after the rollback
   * - ``sched_rollback_cycle``, ``sched_rollback_cycle_obs2``
     - ``OBS_CTRL.SHARE`` of 1, the three lowest chains of input 0 cycled
       through an image swap and a ``CH_CMD.ROLLBACK`` at every pair of
       strobes for 24 rounds, the last chain of the input left alone, with
       8 chains in the two-input build
     - 24 rollbacks of each cycled chain, the last chain picked at least
       three times, and every wait of every chain eligible by its
       ``CH_STATUS`` polls within ``(1 + T) * N + ceil(N / R)`` picks, with
       at least twice as many waits checked as the input serves chains.
       Seed 1 saw at most 6 picks against a bound of 16
   * - ``outcome_ready_rollback``, ``outcome_ready_rollback_obs2``
     - eight rounds of an adaptive update of chain 0 built and shown ready,
       the scheduler turned off with the chain still in flight, then
       ``CH_CMD.ROLLBACK`` with the strobe held
     - ``RESULT`` superseded, the shadow empty and the rollback pending in a
       status read set up ``2 + 6 + NUM_CHAINS`` cycles after the write
       (even rounds), and the same with ``IN_FLIGHT`` clear in one set up
       ``2 + 8 + NUM_CHAINS`` cycles after it (odd rounds), then the rollback
       at the boundary. Both builds read ``IN_FLIGHT`` clear in the first
       read of every round
   * - ``outcome_init_invalidation``
     - ``CH_CMD.INIT`` with the builder idle, completing in cycle ``t + d``
       for ``d`` from -7 to 2 around the strobe in cycle ``t`` of a commit
       that changes the chain's ``CH_ENV``
     - aborted with ``RESULT`` 7 up to ``d`` of -4, built after the
       invalidation and swapped in from -3, the model compared at each
   * - ``guard_fault_edges``, ``guard_fault_edges_obs2``
     - chain 0 clipping in DPD bypass, off probation. ``GUARD_CLIP_LIMIT``
       tightened and relaxed by a write completing in ``t``, ``t + 1`` and
       ``t + 2`` around a strobe in cycle ``t``, ``IRQ_STATUS`` read set up
       in ``t + 5`` and in ``t + 6``, a strobe over the limit of the chain
       muted already after a W1C of ``FAULT``, and ``CH_CMD.CLEAR_FAULT`` of
       the muted chain completing in every cycle from ``t - 2`` to ``t + 4``
     - a write up to ``t + 1`` decides the strobe and a later one the next,
       ``FAULT`` 0 and 1 in the two reads, no ``FAULT`` from a chain muted
       already, a clear up to ``t + 1`` followed by the mute of ``t + 4``
       with ``FAULT`` and a later one leaving the chain unmuted, every output
       and read against the model, and a clip counted by the model in each
       slot that a timed strobe over the clip limit closes
   * - ``guard_power_limit_edges``, ``guard_power_limit_edges_obs2``
     - ``guard_fault_edges`` with ``GUARD_PWR_LIMIT`` written in ``t`` to
       ``t + 3``, muting every chain
     - as for the clip limit, with a write up to ``t + 2`` deciding the
       strobe in ``t``
   * - ``guard_sat_limit_edges``, ``guard_sat_limit_edges_obs2``
     - ``guard_fault_edges`` with ``GUARD_SAT_LIMIT`` written in ``t``,
       ``t + 1`` and ``t + 2``, chain 0 in DPD with a gain of 2 and no CFR
     - as for the clip limit
   * - ``clear_fault_in_strobe``, ``clear_fault_in_strobe_obs2``
     - ``clear_fault_at_strobe`` with the ``CLEAR_FAULT`` alone completing in
       the strobe cycle, on more seeds
     - the clear served before the check, the chain muted again by the
       strobe and its rollback taking effect
   * - ``top_clear_fault_mid_capture``, ``top_clear_fault_mid_capture_obs2``
     - only a random chain and the chain above it adapt. The first is
       faulted on overrange with ``OVR_LIMIT`` of 2, and
       ``CH_CMD.CLEAR_FAULT`` completes 2,000 cycles into the capture of the
       second, whose neighbor B it is, twice
     - ``FAULTED`` clear 10 cycles after the write, the neighbor's capture
       completed with no abort and the switch held to its end, and the
       cleared chain picked after it with a completed capture
   * - ``top_clear_fault_muted_mid_capture``,
       ``top_clear_fault_muted_mid_capture_obs2``
     - the same with the faulted chain also muted by a clip limit of 3
     - the same with ``MUTED`` clear as well and the output back from the
       mute's end against the model. The capture aborts within 100 cycles of
       the clear, with ``CH_OBS`` counting an abort and no completed
       capture, because the neighbor turns live (specification, Capture)
   * - ``temp_absolute``, ``temp_absolute_obs2``
     - readings in reset, beyond ``NUM_CHAINS`` and of ``0x800``, then
       absolute steps after an init with points loaded by DMA: between two
       points, a single point, on a grid point and below every valid point,
       then the hysteresis, an invalid point between valid ones and a reading
       above every valid point
     - dropped readings, every row of the ``c(T)`` table, ``CH_TEMP`` and
       ``CH_TSTAT`` against the model
   * - ``temp_delta``
     - image sets loaded with and without a temperature, then ``TEMP_EN``
       with ``ADAPT_EN`` off and readings moving
     - no step at the image's own temperature, absolute step on a valid set
       without one, delta steps from an image set and from a step's set
   * - ``temp_hold``, ``temp_hold_obs2``
     - a step on probation rolled back by ``CH_CMD.ROLLBACK``, then by a
       mute on probation, then a step failing the bound check
     - ``HOLD``, ``HELD``, ``HOLD_T`` and ``IRQ_STATUS.TEMP_HOLD``, no step
       while held, the hold ended by temperature and by ``TEMP_CLEAR``
   * - ``temp_bound``
     - one point per chain with a coefficient at the bound, just above it
       (I and Q, positive and negative) or well above it, and
       ``SOLVE_COEF_BOUND`` of 0.5
     - a coefficient equal to the bound builds, every other step fails with
       ``HOLD`` and nothing built
   * - ``temp_table``
     - table loads with SLVERR and DECERR on a middle beat, ``SAVE`` on an
       invalid, an unjudged and a judged active bank and while another runs,
       ``SAVE`` with ``TEMP_CLEAR`` in one write, exports of every chain and
       one across a 4 KiB boundary
     - a failed load leaves the point, export equal to what was loaded and
       saved, ``POINT_VALID``, refusals with ``PSLVERR``, kinds 6 and 7
       refused
   * - ``temp_adapt``
     - a commit setting ``ADAPT_EN`` while the chain's step waits behind three
       inits, and while it builds, with the scheduler running
     - the waiting step dropped (result 4), the building step swapped in,
       no pick of the chain before that swap and a pick after it
   * - ``temp_meet``, ``temp_meet_obs2``, ``temp_meet_rollback_started``,
       ``temp_meet_grid_building``
     - each row of Outcome where requests meet that involves a step, a point
       or a reading, from a reset each: rollback, init, image and table load,
       ``SAVE``, mute, invalidation and grid commit against a waiting or a
       started step, readings in every cycle around a step's start, and a
       grid commit placed from 0 to 400 cycles after a table load's last beat;
       ``+ROWS`` names the rows that a list entry runs
     - the outcome of the row, or either outcome where the order is free,
       and for a rollback of a computing step ``STEP_STARTED`` low with
       ``STEP_RESULT`` 5 by the end of the compute phase
   * - ``temp_update``, ``temp_update_obs2``
     - chain 0 adapting with ``TEMP_EN`` set and updates let through, its
       reading moved after a capture, inside one after its start and before
       a pick
     - ``T_SET`` of each update equal to the reading at its capture start,
       every ``CH_TEMP`` and ``CH_TSTAT`` read compared by the scoreboard
   * - ``temp_capture_start``, ``temp_capture_start_obs2``
     - chain 0 adapting with ``TEMP_EN`` set and ten captures with the gate
       high and the buffer free. Readings of chain 0 are placed from 3
       cycles before to 2 cycles after the capture start, alone, back to
       back, or followed by a reading of no temperature (``0x800``) or of
       chain 4, with readings of chain 2 in the other cycles around the
       start. With two inputs the cases are repeated with chain 2 adapting
       on input 1.
     - ``T_SET`` of each update equal to the last reading of the chain that
       arrived 2 or more cycles before the start, ``T`` of both chains equal
       to their last reading. The start is ``OBS_SETTLE`` cycles after the
       switch enable rises, and the exported observation samples must agree
       with the output history from that cycle
   * - ``temp_revisit``, ``temp_revisit_obs2``
     - every chain adapting with ``TEMP_EN`` set and points loaded, random
       readings every 2,000 cycles for 240,000 cycles with the scheduler
       running, updates let through and a strobe every 30,000 cycles
     - ``STEP_QUEUED``, ``STEP_STARTED`` and ``STEP_RESULT`` low in every
       poll, every chain observed and updated, the swaps and rollbacks
       followed from ``CH_UPDATES`` so that ``CH_STATUS``, ``CH_TEMP``,
       ``CH_CLIP``, ``CH_OVF`` and ``CH_UPDATES`` match the model at the end
   * - ``shape_identity``
     - random pulse tables and a pattern of random samples and peaks sent
       twice on every chain, once with ``CFR_SHAPE.EN`` low and once with
       one carrier at offset 0, weight 1.0 and the stage's own prototype, the
       other carriers disabled with random settings, once per stage with the
       other stage's threshold at full scale
     - every output sample of the two passes equal, ``CPULSE`` equal to the
       pulse table with a zero imaginary part
   * - ``shape_commit``
     - peaky traffic with the strobe every 1,100 cycles. Random carriers
       committed by a ``COMMIT`` completing in the strobe cycle and one cycle
       before it, a ``CAR_WEIGHT`` write followed by a ``COMMIT`` set up in
       the next cycle with a strobe 100 cycles later, every shaping register
       written while pending, a second write 100 cycles into a synthesis and
       ``CFR_SHAPE`` cleared 50 cycles into one
     - ``COMMIT`` held to the end of the synthesis and applied at the strobe
       after that with the model's pulse, refused writes leave the registers
       and ``PULSE_STALE`` unchanged, restart and abandon timing,
       ``PULSE_STALE`` read just after the write, in its last set cycle and
       after it
   * - ``shape_boundary``
     - a peak on every chain at offsets -40, -33 to -30, -2 to 2, 30 to 33
       and 40 from the boundary of a commit with new pulses and 1 to 4 random
       carriers, ``CFR_SHAPE.EN`` set in three commits of four, once for
       stage 1 and once for stage 2
     - blackout edges and the complex pulse by peak index, also where the
       shape is switched
   * - ``shape_random``, ``shape_random_obs2``
     - eight rounds of random CFR settings and pulses, 0 to 4 carriers with
       random offsets, weights and prototypes and ``CFR_SHAPE.EN`` cleared in
       every third round, committed under peaky traffic with the strobe every
       1,500 cycles
     - every carrier count, the shape switched on and off by commits with
       every output sample compared, ``CPULSE`` against the model,
       ``CH_CANCEL1`` and ``CH_CANCEL2`` of every chain read around the
       cycles in which they change (some of them not 0), latency 96 with the
       shape off and on

The loop tests run the loop on the plant models (Plant models and target
checks) in ``gd_plant_tb`` with 4 chains, OFDM on every chain, the CFR
bypassed unless the table says otherwise, and every chain adapting from the
identity set. They do not compare the output samples with the model. They
run at the reset ``GUARD_MARGIN``, and ``check_verdicts.py`` follows
``check_loop.py`` on every one of them, printing the number of failed
verdicts and failing the run on a verdict that rolled back the better set.

.. list-table:: Loop tests
   :header-rows: 1

   * - Test
     - Stimulus
     - Cover points
   * - ``loop_obs1``, ``loop_obs2``
     - two sweeps of updates
     - ACLR after the second update against the NumPy solution applied with
       the same steps
   * - ``loop_obs1_undamped``, ``loop_obs2_undamped``
     - two sweeps of updates
     - ACLR against the NumPy solution with the last update applied in full
   * - ``loop_obs1_tracking``
     - three sweeps, the third at ``mu = 1/2``
     - tracking with a damped step against the NumPy solution with the same
       steps
   * - ``loop_obs1_cfr_clip``
     - ``loop_obs1`` with the CFR on, the clipper at a level of 11,500
       (about 6 dB above the rms of the signal) and ``ENV_SHIFT`` 3
     - clip hits and envelope limit in the basis, clipper regrowth taken out
       of the figure
   * - ``loop_obs1_silent_neighbor``
     - ``loop_obs1`` with chain 1 disabled for the whole run
     - chains 0 and 2 solved without the columns of their silent neighbor,
       liveness in the export trailer
   * - ``loop_temp``, ``loop_temp_obs2``
     - temperature points saved from the loop and a step between them
       (Temperature steps on the plant)
     - ACLR at the middle temperature of the stepped set against the set it
       replaced and against the NumPy solution

Running
-------

``make test`` runs every test of ``dv/tests.list`` in the simulator. Every
seed is a run of its own in a folder of its own, and the runs share the
machine's cores, the longest first by the times of the previous run in the
same folder. The top-level tests use ``dv/tests/top_obs1.f`` or
``dv/tests/top_obs2.f``, which read the design's file list, the memory models and ``dv/tb/tb.f``. The chain
count is set with ``+define+GD_NUM_CHAINS=n``. Tool commands are in
``tools/``.

``make loop-seeds`` runs ``loop_obs1`` and ``loop_obs2`` on eight seeds and
``loop_obs1_shift0`` on three (``dv/tests/loop_seeds.list``), checks each run
as the test and as its undamped variant, and prints the chain with the smallest ACLR improvement and
the largest difference from NumPy of each. It is not part of CI.
``make loop64 SIM=verilator`` runs the 64-chain loop tests on a Verilator
build of each of their file lists with two threads, made once and kept in
``$(BUILD)/verilator``. Its random stimulus differs from the simulator's.

For line and branch coverage the same testbench builds in Verilator with
``--binary --timing --assert`` and the same file list. Verilator stops at the
first ``$error`` unless the run is given ``+verilator+error+limit+n``.

Formal proofs
-------------

Seven invariants of the LUT banks, the actuator and the observation loop are
proved in SymbiYosys at 4 chains. Each harness in ``dv/formal`` states its
properties as single-expression assertions over monitor registers. The same
properties run in simulation, under the same names, as concurrent assertions
in ``dv/sva/gd_bank_sva.sv`` (``gd_bank_sva`` and ``gd_chain_gen_sva``) and
``dv/sva/gd_obs_sva.sv``. The monitor registers behind a proof and its
assertion twin are written once, in ``gd_bank_monitor.sv``,
``gd_chain_gen_monitor.sv`` and ``gd_obs_monitor.sv`` of ``dv/sva``, and both
instantiate the same module. Three properties differ: ``abort_closes`` runs in
simulation as the stronger ``abort_while_running``,
``sample_returned_generation``, which follows the generation that the banks
return with each read, is only proved, and ``recheck_bound`` is proved and
checked in simulation only by the testbench of ``obs_sched``. ``make formal`` runs every ``.sby``
file of ``dv/formal`` and fails on any result other than the one the file
expects, an undecided proof or a timeout included (30 minutes, and 60 for
``gd_chain_gen``).

.. list-table:: Properties
   :header-rows: 1

   * - Invariant
     - Properties
     - Rule
   * - one bank generation per output sample
     - ``reads_one_bank``, ``reads_active``, ``boundary_read_new_active``,
       ``roles_permutation``, ``roles_change_at_boundary``,
       ``active_moves_at_boundary``, ``gen_moves_at_boundary``,
       ``gen_moves_with_active``, ``read_gen_in_force``,
       ``sample_one_bank``, ``sample_generation``,
       ``sample_returned_generation``, ``sample_active_bank``,
       ``generation_names_bank``
     - The 16 reads of a cycle address one bank, the active bank or, at a
       boundary read, the bank that becomes active. Roles change only at a
       boundary read. The generation changes exactly when the active bank
       changes or an invalidation arrives. Every actuator output sample was
       computed from one bank, the bank active at its read, and carries the
       generation of that read, and one generation always names the same
       bank.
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
     - While a chain stays eligible, fewer than (1 + T) N + ceil(N / SHARE)
       picks of other chains are made, whatever the aborts, N being the
       chains eligible at some cycle of the wait and T the retry limit of 2.
   * - recheck bound
     - ``recheck_bound``
     - While a chain stays eligible with its flag held and no lower chain of
       its input holds a flag, at most (1 + T) (SHARE + L + 1) picks of other
       chains are made, L being the other chains whose abort count was not
       zero when the wait started.
   * - held requests
     - ``request_kept``
     - The held flag and force of each chain are the requests raised since
       its last pick, its last overrange fault and the last cancel, and an
       aborted pick gives back the requests that it ended.
   * - renewal
     - ``renew_with_abort``, ``renew_ovr_with_renew``,
       ``renew_at_retry_limit``
     - A renewal comes only with an abort, and ``m_renew_ovr`` only with a
       renewal. In simulation, the abort that follows T aborts of a chain in
       a row, with no completed capture between them, renews it and no other
       abort does.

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
     - 8 s
   * - ``gd_chain_gen``
     - ``gd_act`` and ``gd_bank``, one chain
     - ``abc pdr``
     - proved, unbounded
     - 3 s
   * - ``gd_obs_switch``
     - ``gd_obs``, one input serving 4 chains
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 7 s
   * - ``gd_obs2_switch``
     - ``gd_obs``, input 1 of the two-input build
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 5 s
   * - ``gd_obs_revisit_share1``
     - ``gd_obs``, one input serving 4 chains, SHARE 1
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 9 s
   * - ``gd_obs_revisit_share2``
     - ``gd_obs``, one input serving 4 chains, SHARE 2
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 11 s
   * - ``gd_obs2_revisit_in0_share1``
     - ``gd_obs``, input 0 of the two-input build, SHARE 1
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 6 s
   * - ``gd_obs2_revisit_in0_share2``
     - ``gd_obs``, input 0 of the two-input build, SHARE 2
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 6 s
   * - ``gd_obs2_revisit_in1_share1``
     - ``gd_obs``, input 1 of the two-input build, SHARE 1
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 6 s
   * - ``gd_obs2_revisit_in1_share2``
     - ``gd_obs``, input 1 of the two-input build, SHARE 2
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 4 s
   * - ``gd_obs_recheck_share1``
     - ``gd_obs``, one input serving 4 chains, SHARE 1
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 7 s
   * - ``gd_obs_recheck_share2``
     - ``gd_obs``, one input serving 4 chains, SHARE 2
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 8 s
   * - ``gd_obs2_recheck_in0_share1``
     - ``gd_obs``, input 0 of the two-input build, SHARE 1
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 4 s
   * - ``gd_obs2_recheck_in0_share2``
     - ``gd_obs``, input 0 of the two-input build, SHARE 2
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 4 s
   * - ``gd_obs2_recheck_in1_share1``
     - ``gd_obs``, input 1 of the two-input build, SHARE 1
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 5 s
   * - ``gd_obs2_recheck_in1_share2``
     - ``gd_obs``, input 1 of the two-input build, SHARE 2
     - ``smtbmc yices``, k-induction, depth 12
     - proved, unbounded
     - 5 s

Every proof starts from reset and leaves all other inputs free. In
``gd_bank`` and ``gd_chain_gen`` the RAM wrapper ``gd_ram_1r1w`` is replaced
by a model without storage whose read returns the bank it was read from, because
the properties concern addresses, enables and the bank a word came from. The
revisit proofs hold ``OBS_CTRL.SHARE`` constant and cut the settle, capture
length, capture delay and overrange counters of ``gd_obs`` to free values, so
a capture may complete or abort at any time and an overrange may fault the
chain on any abort. Every abort cause, flag, force, cancel, clear, mute,
release and ``dl_gate`` is a free input, which includes the gate held open.
They watch one chain, chosen freely at reset and then held, and carry lemmas
that sort the picks of its wait into picks of older chains (at most one per
abort the older chain has had, plus one), flagged or forced picks of younger
chains (bounded by the share credit) and one pick decided on candidates that
did not yet hold the watched chain. The switch proofs carry lemmas that tie the monitors to the
state register and counters of ``gd_obs``, so that induction closes over the
4,096-cycle capture. The recheck proofs are set up like the revisit proofs and
watch a chain while it is eligible with its flag held and no lower chain holds
a flag. Their lemmas sort the chains picked in that wait into chains whose
first pick earned share credit (at most SHARE, because the credit stays in
the share count), chains whose abort count was not zero at the start, and one
chain that was on the switch at the start or was picked on candidates that
did not yet hold the watched chain, and each of them is picked at most
``1 + T`` times. Every ``gd_obs`` proof also proves ``request_kept``, with
the lemmas ``busy_not_faulted`` (the chain on the switch is never faulted),
``event_names_sel`` and ``taken_matches`` (the requests that the current
pick ended).

In simulation ``revisit_bound`` needs no qualification for the downlink
gate, because the bound counts picks and a closed gate only delays them. It
is disabled in reset and judged per wait, with N the chains eligible in some
cycle of the wait and SHARE its smallest setting.

One rule is narrower than a plain reading of the invariants. The generation
also advances at an invalidation, which arrives with the commit and not at a
boundary read.
