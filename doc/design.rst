Gorontalo-DPD design
====================

The block is one clock domain with one synchronous reset. ``gd_top`` connects
four parts: the chain array ``gd_top_array`` (one ``gd_cfr``, ``gd_act`` and
``gd_bank`` per chain), ``gd_top_loop``, which holds the loop state and one
``gd_obs``, ``gd_cap`` and ``gd_align`` per observation input,
``gd_top_update`` with the solver ``gd_solve`` and the LUT builder
``gd_lutb``, and ``gd_top_control`` with the register file ``gd_regs``, the
``gd_dma`` and the ``gd_guard``. Shared widths,
fields and constants are in ``rtl/gd_defs.vh``. Common pieces are in
``rtl/lib``.

Reset tree
----------

``rst_n`` drives one register stage (``gd_reset_stage``) in ``gd_top`` and
the gates of the handshake ports, and nothing else. Each part of ``gd_top``
takes that stage and places a second, last stage for each of its units, one
for its own registers, one for the three units of each chain and one for each
group of eight chains in ``gd_top_array``. The solver spans much of the die,
so it takes the first stage itself and places the last stage per part, per
lane chain and for its own registers. Every register thus sees ``rst_n``
through exactly two stages, and each stage drives only the registers of one
unit or group, so a reset path is an ordinary register path of one block.
The stage register is kept, so synthesis does not join the copies, which all
load the same value. ``gd_top`` ANDs every handshake output with ``rst_n``
and both stages, which holds it low from the first cycle of reset until the
registers' own reset values take over, and closes the DMA's AXI handshake
inputs over the same cycles, so the DMA counts no transfer that the memory did
not see. The APB select is not closed, because the register file needs it held
through an access. An access already started completes inside the register
file, but its ``PREADY`` never reaches the port, and the reset two cycles
later clears the registers it wrote.

A register is reset when its content could reach an output, a status
register, a counter or a control decision before it is overwritten from cycle
R+2 on. The other datapath registers are not reset, and their contents are
masked by a valid or fill flag, or unused, until they have refilled. The
actuator's own sample input is reset for this reason, because after a reset of
one cycle it would carry the sample of the reset cycle into the bypass tap and
the slot power. Its envelope and neighbor inputs reach only the predistortion
terms, which no commit can turn on before those lines have refilled.

Chain pipeline
--------------

The top registers the input samples, zeroing the samples of cycles with
``s_tx_valid`` low, and runs one pipeline of three flags beside the samples
for all chains: valid, boundary (every strobe) and commit boundary. The valid
flag gates only the output. The zero sample of an invalid cycle passes the CFR
and the actuator like any other, so the pulse tails it picks up in the CFR
reach the memory, neighbor and address taps of the samples after it. Each unit
gets the flags aligned with its own input and switches its working copy of a
setting when the flag reaches the point where the setting is used. The active
copies from ``gd_regs`` are registered near their use and are stable for a
whole slot, so this is safe.

The flags, the CFR settings and the builder's bank writes are registered once
per group of eight chains, and each flag takes its last stage in that group
register, so no register drives more than one group. The working copies of
the two complex pulse tables are also kept once per group (``gd_cfr_pulse``),
because every chain switches them at the same sample.

The cancellation energy sums stay in each chain's ``gd_cfr``.
``gd_top_cancel`` serves the register file's read of one chain: it registers
the chain index of ``s_cancel_chain``, selects in three registered levels of
four, and returns ``{stage 2 sum, stage 1 sum}`` on ``m_cancel``
``GD_CANCEL_RD_LAT`` (4) cycles after the index. The first level reads the
sums in the cycle after the index, and chains past ``NUM_CHAINS`` read 0.

.. list-table:: Sample timing, cycles after the sample is on ``s_tx_data``
   :header-rows: 1

   * - Point
     - Cycle
   * - ``gd_cfr`` input (after the input register)
     - 1
   * - ``gd_cfr`` clamped envelope out
     - 84
   * - ``gd_cfr`` clipped sample out
     - 87
   * - ``gd_act`` envelope input register
     - 85
   * - ``gd_act`` sample and neighbor sample input registers
     - 88
   * - ``gd_act`` predistorted sample out
     - 95
   * - ``m_tx_data`` (output gating register)
     - 96

The boundary sample B is on ``s_tx_data`` 32 cycles after the strobe. The
strobe is registered in ``gd_regs`` (``m_bnd`` in cycle t+1), so B reaches the
``gd_cfr`` input in cycle t+33. ``s_commit_notice`` marks the sample B-31 at
the ``gd_cfr`` input (cycle t+2), which gives stage 1 notice of B before it
decides a peak whose pulse would reach B.

Unit interfaces
---------------

The port lists are in the unit files. The rules below complete them.

gd_regs
~~~~~~~

* ``m_bnd`` is a one-cycle pulse in the cycle after ``slot_strobe``.
  ``m_commit`` pulses with it when a commit is applied, and every active
  output shows the new values from that cycle on.
* ``m_ch_env_changed`` pulses with ``m_commit`` for each chain whose shift or
  offsets changed.
* ``m_ch_nbr_a`` and ``m_ch_nbr_b`` are resolved chain indices, not offsets.
* ``m_cmd_valid`` pulses for each accepted ``CH_CMD`` write with its chain, all
  six command bits and ``m_cmd_point``. A write with INIT is refused when
  ``s_cmd_init_ready`` is low or when the builder's four-entry init queue is
  full, counted as ``s_cmd_init_level`` plus an init still on its way, as for
  ``DMA_CMD``. The top hands SAVE and TEMP_CLEAR to ``gd_temp`` and the other
  bits to their units.
* A write with SAVE is refused while ``s_save_busy`` is high, when the chain's
  active bank is not both valid and judged, and for 8 cycles after an accepted
  SAVE. The busy flag, the valid bits and the judged bits are registered in
  ``gd_regs``, and the 8 cycles cover the trip of the command to ``gd_temp`` and
  of ``m_save_busy`` back, so ``gd_temp`` must raise it within 5 cycles of
  ``s_save_valid``.
* ``m_dma_valid`` pulses for each accepted ``DMA_CMD`` write with its kind,
  chain and point. The write is refused when KIND is 0, 6 or 7 and when the
  four-entry queue is full, counted as ``s_dma_level`` plus a command still on
  its way. The queue's own ready is not used, because it is low in the first
  cycle after reset. ``m_dma_load_accept`` with ``m_dma_load_chain`` marks an
  image or table load in the cycle its write completes, one cycle ahead of
  ``m_dma_valid``.
* A read of chain words 3 to 10 (``CH_STATUS`` to ``CH_OBS``) raises
  ``m_stat_req`` for one cycle with the chain and word index, and the access
  completes when ``s_stat_ack`` pulses with ``s_stat_data``. A write to a
  clearable word raises ``m_stat_clear`` in the same way.
* ``CH_TEMP`` and ``CH_TSTAT`` are answered inside ``gd_regs`` from the words
  ``s_ch_temp`` and ``s_ch_tstat`` of ``gd_temp`` through a select in two
  registered steps (``gd_regs_temp_read``), with three wait states. They never
  reach the status port.
* The temperature settings and ``m_ch_temp_en`` change with ``m_commit`` like
  every other active output. ``m_temp_hyst`` shows a written 0 as 1, and a read
  of ``TEMP_HYST`` returns the 0.
* ``s_irq_event`` carries one-cycle event pulses for the ``IRQ_STATUS`` bits.
  The COMMIT bit is made inside the register file.
* ``m_cpulse1`` and ``m_cpulse2`` are the active complex pulse tables, tap
  ``j`` in bits ``[32j+31:32j]`` with the real part low. They change with
  ``m_commit``. The real pulse tables keep only their shadow copies, because
  a commit with shaping off loads ``(H[j], 0)`` into the complex tables.
* A ``CH_CANCEL1`` or ``CH_CANCEL2`` read puts the chain on
  ``m_cancel_chain`` from the cycle after its setup cycle and takes
  ``s_cancel`` ``GD_CANCEL_RD_LAT`` (4) cycles later, so it completes with
  five wait states. The chain stays on the port until the next such read.
* ``gd_regs_shape`` holds ``CFR_SHAPE``, the carrier registers, the stale
  bit and the synthesis tag. An accepted write to one of them or to a pulse
  table increments the tag and, with ``EN`` set after the write, sets the
  stale bit and pulses ``m_synth_start`` in the next cycle. The bit clears on
  ``s_synth_done`` with the current tag, and tap writes with another tag are
  dropped. A ``COMMIT`` write is not started while the bit is set, so the
  access waits with ``PREADY`` low and is decoded again in the first cycle
  after.
* ``s_apb_pready`` is the ready flop ANDed with the unit's reset. The top
  ANDs it again with ``rst_n`` and the reset stages (Reset tree), as it does
  ``m_tx_valid`` and the AXI valid and ready outputs.

gd_cfr
~~~~~~

* ``s_valid`` and ``s_data`` are the top's registered input. ``s_commit``
  marks B at ``s_data``. ``s_commit_notice`` marks B-31 at ``s_data``, and
  both appear only for commit boundaries. ``s_bnd`` marks B of every
  boundary at ``s_data``.
* ``m_data`` is the clipped sample ``GD_LAT_CFR_DATA`` (86) cycles after
  ``s_data`` and ``m_env`` its clamped envelope ``GD_LAT_CFR_ENV`` (83)
  cycles after ``s_data``.
* ``m_clip_hit`` and ``m_ovf`` are event pulses at a fixed delay.
* The settings inputs are active copies, except the pulse tables. The unit
  keeps working copies of thresholds, windows, clip level and CFR enable and
  switches each at the boundary as the interface specification states. The
  pulse tables arrive as the working complex copies of the chain's group,
  which ``gd_cfr_pulse`` switches 36 cycles (stage 1) and 76 cycles (stage 2)
  after ``s_commit``.
* ``m_cancel`` holds ``{stage 2 sum, stage 1 sum}`` of the cancellation
  energy. Each sum takes its new value 9 cycles after B was at its stage's
  input, in cycle t+42 (stage 1) and t+82 (stage 2) for a strobe in cycle t.

gd_cfr_shape
~~~~~~~~~~~~

The pulse synthesizer is instanced once in ``gd_top_control`` on the reset of
the register file, and every output leaves a register.

* ``s_start`` with ``s_tag`` starts a run, and a start or a low ``s_enable``
  drops every item in flight.
* ``m_rd_carrier`` and ``m_rd_tap`` index the settings and the two prototype
  tables, which ``gd_regs`` answers from registers in the next cycle.
* ``m_tap_valid`` writes one complex tap of stage ``m_tap_stage`` with
  ``m_tap_tag``. ``m_done`` comes with the last tap of stage 2, 271 cycles
  after the start.

Between a reset and the first start every output except ``m_tap_data`` reads
zero, from the first cycle after the reset for the outputs with a reset and
from the eighth clock edge after ``rst_n`` is asserted for ``m_tap_stage`` and
``m_tap_index``, which are flushed through the six steps.

A run issues one carrier of one tap per cycle, carriers inside taps inside
stages, 264 items in all. Each carrier keeps its phase in an accumulator
that restarts at tap 0 and adds ``phi_k`` once per tap, so no ``phi * j``
product is made. The items then pass six registered steps:

.. list-table::
   :header-rows: 1

   * - Step
     - Work
   * - 1
     - phase index ``n``, prototype and weight select, accumulator update
   * - 2
     - ``w = (a * P) >> 15`` and the two quarter-wave lookups ``Q[r]`` and
       ``Q[256 - r]``
   * - 3
     - ``w * C(n)`` and ``w * S(n)`` as magnitudes with a sign flag
   * - 4
     - low 17 bits of the sums, seeded with the rounding term ``2^14`` at
       carrier 0, the product negated by inversion and a carry-in
   * - 5
     - high 17 bits with the carry of step 4
   * - 6
     - shift by 15 and saturation, then the output register

The 34-bit sums are split into halves one step apart so no add is wider
than 18 bits. The quarter-wave table ``gd_cfr_shape_sine`` is generated by
``scripts/gen_sine_table.py``.

gd_act and gd_bank
~~~~~~~~~~~~~~~~~~

* ``s_env`` leads ``s_data`` of the same sample by ``GD_ACT_ENV_LEAD`` (3)
  cycles, and ``s_env_bnd`` and ``s_env_commit`` mark B at ``s_env``.
  ``m_data`` follows ``s_commit`` by ``GD_LAT_ACT`` (7) cycles.
* ``s_env``, ``s_data``, ``s_nbr_a`` and ``s_nbr_b`` arrive one cycle ahead
  of their flags and go straight into input registers of ``gd_act``. The
  top feeds them from the ``gd_cfr`` outputs and the neighbor select.
* ``m_rd_en`` with ``m_rd_idx`` reads the 16 branch words of one output sample
  in one cycle. ``m_rd_bnd`` is asserted with the read of sample B at every
  boundary. ``gd_bank`` applies the boundary event so that this read already
  uses the new roles, and returns the data, the active valid bit and the bank
  generation in the next cycle.
* Each branch keeps its three banks in three 64 by 64 register files
  (``fakeregfile_64x64``), one per bank, through ``gd_ram_1r1w`` with
  64-word blocks, so the bank is the upper part of the word address on both
  ports. A
  chain's ``gd_bank`` holds 48 macros. The 128 by 64 register file is not
  used, because its supply straps begin too close to its pins to route.
* ``m_gen`` is the bank generation used for the sample on ``m_data``.
* ``m_pwr`` is ``(y_i^2 + y_q^2) >> 16`` of the output at a fixed delay.
* ``m_roles`` is ``{last-good, shadow, active}`` and ``m_role_valid`` the valid
  bits in the same order.
* Every input other than ``s_rd_en``, ``s_rd_idx`` and ``s_rd_bnd`` passes
  an input register, so it acts one cycle after it reaches the port. The read
  side stays unregistered because the latency budget has no cycle to spare.
* A build begins with ``s_build_start``, which carries the job's generation
  ``s_build_gen`` and ``s_build_check``, high for an update or a step and low
  for an init or an image. The bank answers with ``m_build_started``,
  ``m_build_refused`` (a rollback is pending) or ``m_build_stale`` within
  three cycles. A checked start whose generation is not the chain's once the
  events of its cycle are applied is answered stale and builds nothing. Writes
  are taken only while the shadow is building and go to the shadow bank.
  ``s_build_done`` makes the shadow ready. ``m_build_abort`` pulses when an
  accepted rollback or an invalidation ends a build.
* ``s_judge`` and ``s_rollback_req`` carry the generation they were decided
  on (``s_judge_gen``, ``s_rollback_gen``). A request whose generation is not
  the one after the events of its cycle is dropped and answered by
  ``m_stale`` two cycles after the port. Otherwise a rollback request is
  answered by ``m_rollback_ack`` or ``m_rollback_refused`` at the same time.
  ``m_swap`` and ``m_rollback_done`` pulse in the cycle after the boundary
  read.
* ``s_invalidate`` clears the three valid bits, empties the shadow, drops a
  pending rollback and increments the generation.

gd_lutb
~~~~~~~

* Jobs come from the solver (40 coefficients), the DMA (40 coefficients),
  the init command and ``gd_temp`` (a step), and run one at a time in arrival
  order.
* A job writes its set into the coefficient store at the chain's shadow bank,
  starts the build with the chain's bank, writes the 16 by 64 words and ends
  with ``m_bld_done``. ``m_job_valid`` reports each finished or dropped job.
  ``m_job_ok`` is low when the bank refused or aborted the build.
* ``m_bld_chain`` selects the bank that sees ``m_bld_start``, ``m_wr_en`` and
  ``m_bld_done``. The top returns that bank's started and refused pulses one
  cycle later.
* ``s_crd_req`` reads the 40 coefficients of a chain's active set in column
  order, and ``m_crd_count`` gives the update count of that set. The count of
  each physical bank is kept beside the coefficient store and written when a
  build starts on the bank: 0 for an init, 7 for an image and ``s_upd_count``
  for an update. A rollback therefore brings back the count of last-good.
  The set's temperature and whether a step built it are kept the same way.
* An update carries ``s_upd_gen``, the generation of its capture, and a step
  the generation of its hand-over. The builder compares it with the chain's
  generation in the cycle it picks the job, and the bank compares it again
  when it takes the start, two or three cycles later, so a rollback, swap or
  invalidation in between is also caught. A stale update is drained without
  a build and reported with ``m_job_ok`` low and on ``m_stale_valid``, which
  ``gd_top_update`` merges into ``m_res_*`` with code 5. A stale step ends
  with step result 3.
* ``gd_lutb_cancel`` keeps the kind of the last build of each chain. A rise
  of ``s_ch_rb_pending`` while that build is ready and no swap takes it in
  the same boundary read means that the accepted rollback cancelled it, and
  unless a step built it, the cancel is reported on ``m_job_*`` with
  ``m_job_ok`` low, lowest chain first, in a cycle in which the builder
  reports no job of its own. The guard then shows ``RESULT`` 7, and the loop
  releases the chain of an update, as for a build that the acceptance aborts.

gd_obs, gd_cap and gd_align
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``s_elig`` has every eligibility condition except in-flight and the
  overrange fault, which ``gd_obs`` keeps. ``gd_top_loop`` registers it
  with ``m_step_block`` of ``gd_temp`` already folded in, so a chain whose
  step is building or ready is not eligible. ``s_release`` pulses end
  in-flight.
* ``s_flag`` and ``s_force`` are request pulses, which ``gd_obs`` holds in
  ``flag_hold_reg`` and ``force_hold_reg`` until it picks the chain and the
  capture of that pick does not abort. The top passes the guard's flag only
  while the chain is in flight or in the cycle after ``s_rollback_done``.
  ``s_cancel`` drops the held requests of a chain. The top raises it in the
  cycle a commit clears ``CH_CTRL`` enable, DPD or adaptation, the guard
  mutes the chain or its active bank becomes invalid, and ``gd_obs`` drops
  the requests itself when it faults the chain.
* ``s_clear_fault`` carries the clears that the guard has taken
  (``m_fault_clear``), one cycle after the command reaches the guard, and
  ``gd_obs`` clears ``FAULTED`` and the overrange count of the chain in the
  next cycle. The guard alone
  decides whether a clear counts, so the mute, the sticky bits, ``FAULTED``
  and the overrange count follow one rule.
* ``m_renew`` and ``m_renew_ovr`` reach the guard with ``m_event_chain``,
  which sets ``CH_STATUS.RENEWED``, raises ``IRQ_STATUS.RENEWED`` and, on
  ``m_renew_ovr``, treats a chain on probation as failed.
* ``s_cap_live`` is the selected chain and both its neighbors live, and
  ``s_cap_commit`` and ``s_cap_roles_change`` report a commit boundary or a
  role change of the selected chain. All three are registered in the top.
* ``m_cap_start`` starts a capture with the top's streams. ``gd_cap`` records
  metadata from its inputs in the start cycle and reports ``m_done`` once
  both the references and the observation are written. With each sample it
  records ``s_ref_clip``, the clipper hit of the chain's actuator input at
  the index of ``s_ref_x``. ``m_free`` is high
  when no capture runs and none is held.
* ``gd_align`` reads the held capture, asks the guard for a verdict, streams
  the aligned window to the solver when told to go, and releases the capture.
* An export locks the buffer through ``s_exp_lock`` only while no capture runs
  and none is held, and ``m_free`` stays low until the lock drops.

gd_solve
~~~~~~~~

* The arbiter grants whole streams, oldest request first.
* For each stream the solver reads the chain's active set, accumulates,
  factors, and either sends an update job or reports the reason it withheld
  one. ``m_res_valid`` reports every outcome, including a stale capture.

gd_guard
~~~~~~~~

* The guard keeps every per-chain counter and the stored error metric, and
  answers the chain status reads of ``gd_regs``.
* ``m_judge_gen`` and ``m_rollback_gen`` carry the generation each request
  was decided on: the capture's for a verdict, and the chain's ``s_ch_gen`` in
  the cycle of a mute, an overrange fault, a renewal or a ``CH_CMD.ROLLBACK``.
  ``s_stale`` from the bank sets ``CH_STATUS.STALE``.
* An invalidation, and the swap that brings in the build of an init, clear
  the chain's stored metric and its probation. The ``CH_CMD.INIT`` write
  alone clears neither. The shadow counts as holding an init's build from the
  end of the init's job until a swap, a rollback acceptance or effect, an
  invalidation or ``s_bld_replaced``.
* ``s_bld_replaced`` pulses when a build starts in a shadow that was ready.
  The top derives it from the bank's start pulse and shadow state, and the
  guard sets ``CH_STATUS.RESULT`` to superseded.
* ``CH_CMD.CLEAR_FAULT`` drops the mute at once and clears the sticky status
  bits at once when no rollback request of the chain is in flight. With one in
  flight it clears them four cycles after the write, because the banks answer
  a request in the third cycle after the guard raises it. The answers to every
  request made up to the clear are then recorded and cleared, and the answer
  to a later request, which can arrive in that cycle at the earliest, still
  sets its bit. The bank checker asserts that answer time
  (``rollback_answer_time``). A clear that reaches the guard in the cycle of
  the check that requests the rollback of a mute on probation, or later until
  that rollback takes effect or is refused, changes nothing. Only the clears
  that the guard takes go on to the scheduler in ``m_fault_clear``.
* The verdict compares the new code with the stored code and with the floor
  code separately and fails only when it is above both, which is the
  comparison with their maximum in the specification and keeps the maximum
  out of the path into the multiplier. In the cycle the stored code is read,
  the mantissa ``2048 + f`` of the stored code is multiplied by ``MARGIN``
  and registered with its exponent field, and the floor's product is
  ``MARGIN * 2048``. In the next cycle each product is compared with
  ``64 * (2048 + f_new)`` shifted by the exponent difference ``d``. For
  ``d >= 3`` the new code is above whatever the mantissas, for ``d <= -7``
  it is below unless ``MARGIN`` is 0, and in between the compare is 26 bits
  wide. ``MARGIN`` and ``FLOOR`` are taken as they are in the first cycle.
* Every slot check above a limit requests the rollback of a chain on
  probation, also when the chain is muted already, so a set swapped in during
  a mute is judged by the limits. Only the check that raises the mute pulses
  ``m_mute_rise``. The request ends probation in its cycle, also against a
  swap seen in that cycle, whose new generation the request then names, so a
  refused or stale request is not repeated at the next check.
* ``m_release`` pulses end in-flight for outcomes decided in the guard (stale
  at the verdict, rollback refused or dropped as stale). The top adds withheld
  or stale solver results, failed builder jobs, and bank swaps and rollbacks
  taking effect once the chain's verdict has failed or its update has been
  computed. A swap or rollback ahead of the verdict makes the capture stale,
  and the verdict then ends the observation.
* The slot counts are taken at the actuator output. ``m_sat_hit`` of a sample
  reaches the guard 95 cycles after the sample's input cycle, and the array
  delays the clipper's ``m_clip_hit`` by 8 cycles so that it arrives with it.
  ``m_pwr`` arrives two cycles later, so the power slot closes one cycle
  after the flag slots and takes the sample then in the guard's input
  register as its last, adding it straight into the compared total. With the
  strobe in cycle t, ``s_bnd`` is high in t+1, both compare results are
  registered in t+3 and the mute rises in t+4.
* ``m_mute`` is a guard register. The array gates its output register with it,
  and the neighbor feeds at the clipper output, eight samples ahead of that
  register, so the feeds follow a mute and an unmute eight samples after the
  chain's own output. A clear command reaches the guard one cycle after the
  APB write completes and drops the mute in the next cycle.

Chain units as built
--------------------

gd_cfr
~~~~~~

Each stage (``gd_cfr_stage``) holds its working settings, the commit and
notice counters, the blackout, the lowest-free claim and the overflow logic,
and a 34-cycle main-path delay. ``gd_cfr_peak`` computes the power, the
window decision with a fixed two-sample lookahead and the cancellation
amplitude of every sample from one reciprocal square-root read. It squares
the input in byte halves (``x^2 = h^2 2^16 + 2 h l 2^8 + l^2``) and adds the
six partial squares with the power, so the top's input register and the
valid gate meet an 8 by 8 product in their cycle, not a 16 by 16 one.
``gd_cfr_alloc`` is one allocator with its 64-cycle count, tap lookup and
products. The tap register holds the real part and a 17-bit imaginary part,
negated in the lookup cycle for the taps before the peak, so the conjugate
costs no cycle and +32768 is held exactly. The allocator makes the four real
products of the complex product side by side in one cycle, each on a
multiplier of its own. ``gd_cfr_sum`` reduces the sixteen products of
one component and the main path to two rows in six carry-save levels, adds,
rounds and saturates in one stage. The I sum adds ``c_q t_im`` and subtracts
the other products, and the rounding constant absorbs the +1 of every
inverted product. ``gd_cfr_energy`` squares the amplitude of each claimed
peak in the cycle after the claim, adds and shifts the two squares in the
next, and accumulates the slot sum with saturation in the third, where the
boundary mark, delayed with the claim, loads the snapshot and restarts the
sum. ``gd_cfr_clip`` delivers the
clamped envelope three cycles ahead of the clipped sample. ``m_ovf[0]``
pulses 6 cycles and ``m_ovf[1]`` 46 cycles after the peak sample was on
``s_data``, and ``m_clip_hit`` is aligned with ``m_data``. The working copies
load from the active inputs for four cycles after reset, which covers the
top's settings register. Each chain squares its own thresholds and clip
level.

gd_act
~~~~~~

The LUT read is issued 4 cycles after the envelope flags, one cycle after
the sample flags. The stages after the sample flags are address, read,
interpolation, multiply, one carry-save tree, one 39-bit carry-propagate add,
and rounding with saturation and bypass. ``m_gen`` and ``m_sat_hit`` are
aligned with ``m_data`` and ``m_pwr`` follows 2 cycles later. The raw envelope is delayed
and shifted at the read, so a new shift applies to every lagged envelope of
sample B. The bank's read data enters the interpolation without a register.
That cycle holds the macro read, the bank select of ``gd_ram_banked``, the
slope by fraction product with the value added in its tree, and the gain
register. The path crosses from ``gd_bank`` into ``gd_act`` and is timed
through the units' timing models in the synthesis of 64 chains.

gd_bank
~~~~~~~

Events of one cycle are taken in this order:

1. the boundary event, decided from the registered state, whose result the
   flagged read already uses,
2. an invalidation,
3. a judge or rollback request, compared with the generation after steps 1
   and 2 and dropped as stale when it differs. A rollback request is then
   judged against the roles after steps 1 and 2, so a request in the
   boundary-read cycle applies at the next boundary,
4. a build start, dropped as stale when it is checked and its generation
   differs from the one after steps 1 and 2, otherwise refused if a rollback
   is pending after step 3,
5. writes and build done, taken only for a build that was running at the
   start of the cycle and was not ended in it.

A judge in the cycle of a swap is taken only when it names the new
generation, and then judges the new active bank. An invalidation leaves the
judged bit as it is. The comparison uses the generation plus one and plus two
held in registers, so the boundary decision only selects among three
compares. ``SHADOW_VALID`` is set at build done and cleared at any start,
boundary event, cancellation or invalidation. ``m_build_abort`` pulses only
when a build in progress ends, not when a ready shadow is dropped. A build
start deferred by a boundary read waits again if the next cycle is also a
boundary read, which the top never produces.

gd_lutb and gd_dma
~~~~~~~~~~~~~~~~~~

A build takes 1,751 cycles from start to done and evaluates two columns per
step. The coefficient store is one one-port RAM of ``NUM_CHAINS * 120``
words. Jobs take arrival tickets, and jobs of one cycle go update, image,
init, step. A step that an init or image drops keeps its ticket and is
reported when its turn comes. The DMA keeps up to four read and four write
bursts outstanding and stages an image of 20 beats before it hands the set to the builder. Its
AXI handshake outputs are gated with its reset, and the top closes them from
the first reset cycle (Reset tree). A write beat can be offered before the
address of its burst has been accepted.

A table load runs like an image through ``gd_dma_rd`` and its staging buffer,
and the 40 words go to ``gd_temp`` on ``m_tld_*`` instead of to the builder,
so a load that ends with an error hands over nothing. The staging buffer
reads the next beat while the low word of a beat is offered, so the words of
a set or a point leave one per cycle while they are taken, and a table load
holds the table port for 40 cycles. ``m_xfer`` has one bit per chain, set
while an image or table load of that chain is queued or running. A bit rises
in the cycle the ``DMA_CMD`` write completes (``s_load_accept``) and falls
after the end of the command, once its last word was taken or after an error.
``gd_dma`` keeps the kind and chain of every queued command for this, so loads
of several chains are all shown.

A table export is fed by ``gd_dma_table``. It asks ``gd_temp`` for one point at
a time, writes the 40 words, which come without a stall, into a buffer of 20
beats, and offers the beats to the write engine, followed after the eighth
point by the trailer. A request is never withdrawn. After a write error the
command ends only once the words of a point read in progress have arrived, so
no word of it reaches a later command. The capture exporter is started with
no beats during a table export, which stops an export that an earlier write
error left unfinished from reading on while the table's bursts are granted.

A capture export reads the buffer in four passes: the reference words, the
observation words, the observation words again for the clip hits, and one
read for the trailer. An observation read of ``gd_cap`` also returns the clip
hit of its index in bit 32 and the trailer fields in bits 127 to 64, so the
export port keeps its width. ``gd_dma_exp`` shifts 127 clip hits into a
register and queues the beat with the 128th. The clip pass takes 4,096 reads
for 32 beats, which adds about 4,100 cycles to the time the export holds the
buffer. The capture memories are not cleared at reset, so a buffer that has
held no capture exports unknown sample and clip beats in simulation. Its
trailer comes from reset registers and is zero. A write beat that waits for
``wready`` is held in a register that loads only when the beat is taken, so
unknown data stays unchanged while it waits.

The capture memory read and three multiplexers (observation or reference word
in ``gd_cap``, input and pass in ``gd_dma_exp``) reach the beat queue in one
cycle. No register is placed between them, because at 4 chains the read word
leaves ``gd_cap`` within about 880 ps of the edge and about 320 ps of logic
follow in ``gd_dma``, well inside the 2,713 ps cycle.

gd_temp
~~~~~~~

``gd_temp`` sits in ``gd_top_update`` beside ``gd_lutb`` and holds the
temperature readings, the per-chain step state, the table and the step
datapath. Its connection to ``gd_lutb`` (step jobs, active-set reads, result
writes, set temperatures) stays inside ``gd_top_update``. The signals below
cross the border of ``gd_top_update``. ``N`` is ``NUM_CHAINS``.

.. list-table::
   :header-rows: 1

   * - Signal
     - Width
     - Meaning
   * - ``s_temp_valid``, ``s_temp_chain``, ``s_temp_value``
     - 1, 6, 12
     - the temperature port, registered once in ``gd_top`` with the valid
       cleared in reset
   * - ``s_temp_base``, ``s_temp_step``, ``s_temp_hyst``
     - 12, 4, 12
     - active copies of ``TEMP_GRID`` and ``TEMP_HYST``; ``gd_temp`` clears
       the table when base or step differ from its own registered copy
   * - ``s_ch_temp_en``, ``s_ch_adapt_en``
     - N each
     - active ``CH_CTRL.TEMP_EN`` and ``ADAPT_EN``
   * - ``s_ch_env_changed``
     - N
     - the invalidation pulse of ``gd_regs``, which also clears the chain's
       points
   * - ``s_ch_gen``, ``s_ch_active_valid``, ``s_ch_judged``,
       ``s_ch_rb_pending``, ``s_ch_blocked``
     - 8N, N, N, N, N
     - bank generation, active valid, judged, rollback pending, and muted or
       faulted, of every chain
   * - ``s_ch_rollback``
     - N
     - one-cycle pulse when a rollback of the chain takes effect
   * - ``s_cap_start``, ``s_cap_chain``
     - NUM_OBS, 6*NUM_OBS
     - one-cycle pulse when a capture starts, with its chain, so an update
       carries the temperature of its capture start (registered once before
       ``gd_temp``)
   * - ``s_save_valid``, ``s_save_chain``, ``s_save_point``, ``m_save_busy``
     - 1, 6, 3, 1
     - an accepted ``CH_CMD.SAVE``; ``gd_regs`` refuses a ``SAVE`` while
       ``m_save_busy`` is high or the chain's active bank is not valid and
       judged
   * - ``s_clear_valid``, ``s_clear_chain``
     - 1, 6
     - an accepted ``CH_CMD.TEMP_CLEAR``
   * - ``s_xfer``
     - N
     - an image or table load of the chain is queued or running in
       ``gd_dma``, from the cycle its ``DMA_CMD`` write completes
   * - ``s_tld_valid``, ``s_tld_ready``, ``s_tld_chain``, ``s_tld_point``,
       ``s_tld_coef``, ``s_tld_last``
     - 1, 1, 6, 3, 64, 1
     - the 40 words of a table load, handed over only after every beat of
       it arrived with OKAY
   * - ``s_tex_valid``, ``s_tex_ready``, ``s_tex_chain``, ``s_tex_point``
     - 1, 1, 6, 3
     - request to read one point for an export
   * - ``m_tex_valid``, ``m_tex_coef``, ``m_tex_last``, ``m_tex_point_valid``
     - 1, 64, 1, 1
     - the 40 words of that point, one per cycle without backpressure, and
       with the last word whether the point was valid throughout
   * - ``m_ch_temp``, ``m_ch_tstat``
     - 32N each
     - ``CH_TEMP`` and ``CH_TSTAT`` of every chain, from flops
   * - ``m_hold_event``
     - 1
     - one-cycle pulse when a hold starts, for ``IRQ_STATUS.TEMP_HOLD``
   * - ``m_step_block``
     - N
     - a started step of the chain is building or ready; ``gd_obs`` does not
       pick the chain while it is high

The temperature settings, ``TEMP_EN`` and ``ADAPT_EN`` are registered once in
``gd_top`` on their way to ``gd_top_update``, so they change one cycle after
the active copies in ``gd_regs``. The bank state, the rollback pulse, the
invalidation pulse and the commands arrive unregistered, with the timing of
``s_ch_gen`` that the solver takes. The capture start and its chain cross the
long wire from the capture side, so ``gd_top_update`` registers them for
``gd_temp`` alone and ``gd_temp`` sees a start one cycle after the capture
started. To record ``T`` of the start cycle all the same, ``gd_temp_sched``
keeps the chain of the last reading and the ``T`` it replaced for one cycle,
and records that value when the late start names the same chain.

``gd_temp`` has four parts. ``gd_temp_sched`` holds the readings, the
temperature at each capture start, the eligibility, hold and step state of
every chain, the round-robin pick and the ``CH_TEMP`` and ``CH_TSTAT`` words.
``gd_temp_table`` holds the table, the point valid bits and the port.
``gd_temp_interp`` runs a step, and its two ``gd_temp_grid`` find the lower
and upper point and the weight ``f`` for ``T`` and for ``T_set`` in four
stages.

The table is one ``gd_ram_1rw`` of ``NUM_CHAINS * 320`` words of 64 bits,
addressed as ``chain * 320 + point * 40 + coefficient``. At 64 chains the
wrapper builds it from 20 macros of 2048 by 39 bits, and at 4 chains from 10
macros of 128 by 64 bits. The valid bits are flops.

A step runs in the builder's order. When the builder picks it, the step is
checked against the chain's generation, its eligibility and a pending
rollback. The builder then waits for any active-set read in flight, holds
back further reads of the solver, and hands the start to ``gd_temp``, which
takes ``T`` and ``T_set`` in that cycle. The step's table operation reads
four words per coefficient (``lo`` and ``hi`` for ``T``, then for ``T_set``)
and reads the active coefficient through the builder's store port in the
fourth slot. One interpolation pipeline serves both pairs. Its stages are
the difference ``p_hi - p_lo``, three partial products of ``f`` with 11-bit
slices of the difference, their rounded sum, ``p_lo`` plus the product, and
the saturation. The delta sum, its saturation with the bound check, and the
store write follow. The new coefficient is written into the shadow's set 13
cycles after its first read, in the second slot of a later coefficient, so
reads and writes of the store never meet. A step takes 177
cycles from its start to the last word written when the port is free (160
reads, the grid lookup and the pipeline), and the build of 1,751 cycles
follows. A failed bound check, a stale generation or a pending rollback at
that point ends the step before the bank is asked to build.

A save copy takes the table port and then reads the active set through the
builder's active-set read, whose words go to the table instead of the
solver. While a save waits or runs, and from a step's start to its end, the
solver's active-set reads wait in their queue. An operation holds the port
from its grant until the next grant can be made:

.. list-table::
   :header-rows: 1

   * - Operation
     - Cycles
     - Made up of
   * - table load
     - 41
     - the grant and 40 words, which the DMA offers without gaps
   * - export
     - 41
     - the grant and 40 reads
   * - save
     - 47 to 87
     - the grant, two cycles until the builder starts its read, two cycles
       of set-up, 40 reads and two cycles until the last word arrives, and
       40 cycles more when an active-set read of the solver started just
       before the save was accepted
   * - step
     - 167
     - the grant, six cycles of grid lookup and 160 reads

A request waits for at most one operation of each other kind. The longest
wait is that of a table load or an export behind a save, a step and the
other of the two (87 + 167 + 41 = 295 cycles), inside the 300 cycles that
the interface states. An accepted save waits at most 249 cycles. A step
asks for the port in the cycle after its start and waits at most 169
cycles (41 + 87 + 41), so its last word is written at most 346 cycles
(177 + 169) after its start, inside the 530 cycles of the interface. In
``make test TESTS=temp_unit``, with every kind kept waiting at once and
every save as slow as above, the longest waits were 294 cycles for loads
and exports, 248 for saves and 167 for steps, and the last word of a step
was written at most 344 cycles after its start.

A load whose source pauses holds the port through its gaps, and every wait
behind it grows by as much. The DMA never pauses a load, because it stages
the whole point first. The unit testbench does, and its checks and the
bound checkers do not count those cycles.

gd_obs, gd_cap and gd_align
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The scheduler finds the oldest eligible chain with a pipelined comparator
tree (``gd_obs_tree``) and judges overrange only on samples that are written
to the capture, which is why it takes ``OBS_CDELAY``. Ages are a permutation
of ranks. Each chain also has a two-bit count of consecutive aborts. The abort
that finds the count at ``GD_OBS_RETRY`` renews the chain's age and restarts
the count, and ``m_renew`` pulses with ``m_abort``. ``m_renew_ovr`` pulses
with it when the overrange count is not zero after that abort is counted,
which is the case exactly when the renewing abort is an overrange. A fault
and a renewal can come with the same abort. Ranks move one cycle after the
completed capture or the renewing abort, and the tree result waits for them.

A pick of a chain whose abort count is not zero (a retry) earns no share
credit. While a chain waits, every other pick is of one of three kinds. A
chain that is older than the waiting one is picked at most ``T + 1`` times
before it becomes younger, and only its first pick can advance the share
count. A younger chain is picked only as a flagged or forced pick, at most
``ceil(N / R)`` of them, or once by the oldest pick decided in the cycle the
waiting chain became eligible, on candidates that did not yet include it. A
waiting chain therefore sees at most ``(1 + T) * (N - 1) + ceil(N / R) + 1``
picks of other chains, and its own pick comes ``T - 1`` picks inside the
specification's bound or earlier. If every oldest pick earned credit, a
priority pick could follow every retry, and with ``R = 1`` and 4 chains a
chain could be picked 17th against a bound of 16.

A request pulse joins the candidates in the cycle it arrives, ORed with the
held bit, and a pick decided in that cycle ends it. ``taken_flag_reg`` and
``taken_force_reg`` keep the requests that the current pick ended, and an
abort that does not fault the chain sets them back into its held bits. A
cancel of the chain while it is on the switch clears them. The proofs of the
pick bound take ``s_flag``, ``s_force`` and ``s_cancel`` as free inputs, so
they hold for any pattern of held requests, and they also prove that the held
bits follow the requests, picks, aborts, faults and cancels seen at the ports.
The flag bound ``P_f`` of the specification follows from the same kinds of
picks. It is proved at 4 chains by the recheck proofs of ``dv/formal``, and
``obs_sched`` checks it on every wait of a flagged chain with no flag on a
lower chain, in all its runs.

A verdict recheck has a held bit of its own (``recheck_hold_reg``) and goes
to the flagged tree with key 0, against key 1 for every other flag, so it
wins that tree whether or not a share credit is at hand. The other flags
enter the tree only while credit is at hand. ``captured_reg`` marks a chain
in flight whose capture completed on a pick outside the verdict recheck
class, and only such a chain turns the recheck input into a verdict recheck.
The mark ends at the next pick, at the release and when it is used, so every
verdict recheck pick follows a completed pick of its own chain in another
class. A recheck input without the mark becomes a flag, and an aborted
verdict recheck is given back as a flag. A verdict recheck pick leaves the
share count as it is. A pick is held back in a cycle in which the request of
its class is cancelled, so the tree never hands a chain that lost its
request to a class it no longer belongs to. The proofs take
``s_recheck`` free as well. They count the picks of each class apart and
prove that the verdict rechecks follow their captures, that a held verdict
recheck with none below it is picked by the second decision of its wait,
and that P and ``P_f`` hold over the other picks, with the chains picked for
a verdict recheck in the wait counted in L. ``gd_top_loop`` passes a guard
flag on as a verdict recheck when the chain is in flight and its verdict was
answered without a go in the cycle before, and as a flag otherwise, also
when a rollback of the chain took effect in that cycle.

The capture memories are one 4,096 by 129 reference array, with the clip hit
above the four streams, and one 4,096 by 32 observation array. The aligner
reads the hit with ``x`` and passes it through pass 3 to the solver
(``m_sv_clip``). A capture export reads it with the observation samples.
Each memory has one port, and a write takes it ahead of a read. The aligner
reads only a held capture and the export only under its grant, which is given
in the idle state, so no read ever meets a capture write. An abort stops the
writes at once and leaves the part written over the previous capture.
Alignment passes 1 and 2 take 8,101 to 8,131 cycles from capture done to the
verdict request in the unit test. Each correlator lane registers its two
operands after the power select, so the select and the multiply each have a
cycle of their own, and the correlator delays its add, its pass end and the
power step by that cycle. ``m_sv_drive`` is ``Sxx * 17476 / 2^26``. The exponent of
the error stream comes from the bound ``|e| <= |x| + |y~| |1/G|``, because
the gain is only known at the end of pass 2. ``|1/G|`` is bounded by
``|I| + |Q|`` of the Q6.17 inverse, which never falls below it and lies at
most a factor of the square root of two above it (at 45 degrees).

``gd_align_track`` keeps the delay estimate of every chain in flops, with a
known bit per chain that is reset and cleared by the restarts of the
specification (Delay estimate). It reads the chain's estimate the cycle after
the fresh one arrives, forms the 25-bit difference in the next cycle and the
choice and the sum in the third, and the interpolator starts from its output
4 cycles after the fresh estimate. A restart seen in any of these cycles
makes the capture take its fresh estimate.

``gd_align_math`` computes the gain, the inverse gain and the drive on one
shared multiplier (``gd_align_math_mul``), whose 25 by 25 product is formed
from four half-width products and summed in three more stages with no add
wider than 27 bits, so a result comes 7 cycles after its operands.
``gd_align_metric`` forms the error code beside it from the same sums and
``gd_align_math`` reports both when the later one is done. The metric takes
126 cycles from the start of the gain step, or 4 when a sum is zero and 81
when ``D`` is 0:

.. list-table:: Error code steps
   :header-rows: 1

   * - Step
     - Cycles
     - Work
   * - ``P = Syy * Sxx``
     - 22 and 4
     - carry-save accumulation of two partial products per cycle, then the
       resolving add in four 23-bit pieces
   * - ``D = P - Syx_re^2 - Syx_im^2``
     - 46 and 4
     - the same accumulator started at ``P``, each partial product negated,
       the top multiplier bit of each square with negative weight
   * - normalization
     - 3
     - test of ``D``, leading zeros of ``P`` and ``D`` by a seven-level
       search, 24-bit mantissas
   * - ``r = floor(2^47 / mp)``
     - 25
     - one restoring step per cycle on a 25-bit remainder
   * - ``q = md * r``
     - 13 and 4
     - the accumulator again
   * - rounding and code
     - 2
     - guard bit, carry into the exponent, range of ``x``


Solver
------

``gd_solve`` takes one aligned stream at a time, accumulates the Gram matrix
and the cross-correlation of the 40 basis columns against ``e``, factors and
solves while the next stream accumulates, and hands the new set to the
builder. The files are in ``rtl/solve``.

.. list-table:: Submodules
   :header-rows: 1

   * - Module
     - Contains
   * - ``gd_solve_arb``
     - stream arbiter, oldest request first, lowest input on a tie
   * - ``gd_solve_basis``
     - delay lines, envelope, interpolated powers, column values
   * - ``gd_solve_lanes``, ``gd_solve_lane``
     - 128 complex MAC lanes with seven accumulators each
   * - ``gd_solve_store``
     - factorization store, eight banks of 112 sums
   * - ``gd_solve_prep``
     - largest diagonal, Tikhonov term, row exponents, pivot thresholds
   * - ``gd_solve_fetch``
     - scaled sums from the store into the queues of the MAC units
   * - ``gd_solve_chol``, ``gd_solve_mac``
     - both factorizations and the back substitution on eight MAC units
   * - ``gd_solve_post``
     - pivots, rank test, scaling by the reciprocal square root, solution
   * - ``gd_solve_rsqrt``, ``gd_solve_rsqrt_step``
     - reciprocal square root, table seed and two Newton steps
   * - ``gd_solve_update``
     - scaling of ``dw``, damped update, bound check
   * - ``gd_solve_coef``
     - two coefficient slots, the active-set read and the update job queue
   * - ``gd_solve_mul``
     - signed multiplier in three stages

Stream handling
~~~~~~~~~~~~~~~

A granted stream is checked first. When its generation differs from
``s_ch_gen`` of its chain the result is 5 (stale), and when ``s_sv_drive`` is
below ``s_min_drive`` the result is 2 (low drive). Either result is reported
at once and the rest of the stream is taken at one beat per cycle and dropped.
Otherwise ``m_crd_req`` pulses for one cycle and the 40 beats of the active
set are kept in one of two coefficient slots, and the samples are taken at
one beat every seven cycles.

The solver relies on two header fields of the aligner.

* ``s_sv_drive`` is the mean ``p(x)`` over the window.
* Field ``i`` of ``s_sv_exp`` (``x``, ``xA``, ``xB``) is a left shift after
  which every I and Q of that stream over the window still fits Q1.15. The
  field of ``e`` is not used, because ``e`` enters the lanes without rounding.

Basis and accumulation
~~~~~~~~~~~~~~~~~~~~~~

Samples 0 to 4 of the window only fill the delay lines. Samples 5 to 3839 are
accumulated, so every lagged term comes from the same stream. Before the
first sample a header item passes the envelope pipeline with the bound
``min(2^(31 - 2 s_x), env_max)``, and from its interpolated power ``P_k`` the
shift ``h_k`` of each order is chosen as the largest value up to 17 that keeps
``P_k << h_k`` within 1.0. The envelope of a sample is ``env_max`` when its
clip hit is set and ``min(p(x), 2^31 - 1)`` otherwise. The delay lines hold
the interpolated powers, so each lagged envelope comes with the hit of its own
sample. Column ``j`` of branch ``b`` and order ``k`` is then
``round((d_b << s_b) * (P_k << h_k) / 2^9)``, a signed 24-bit mantissa with
the column exponent ``E_j = s_b + h_k``, and ``e`` is ``e << 8``.

Lane ``l`` at step ``t`` holds entry ``n = 128 t + l`` of the 861 sums, taken
row by row from the lower triangle of the 41 by 41 matrix whose last row and
column are ``e``. The entry ``(i, j)`` with ``i >= j`` is
``sum conj(c_i) c_j``, exact in 61 bits. The column values reach the lanes
through one register copy for each group of 16 lanes, and every lane builds
its products from partial products of 13 by 13 bits. After the last sample
the lanes are chained 16 at a time and shift their sums into the store in 112
cycles, so sum ``n`` lands in bank ``n[6:4]`` at word
``7 (15 - n[3:0]) + n[9:7]``. The drain waits until the factorization side is
idle.

Number format of the factorization
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both factorizations work on the matrix scaled by a power of two per row and
column, chosen so that every diagonal entry lies in [1, 4). Every entry of
the scaled matrix and of its factor is then below 4 in magnitude, and is held
as a signed Q3.30 word with the row exponent kept beside it. Dot products
accumulate with 38 fraction bits and are rounded once. The diagonal of the
unregularized pass is the diagonal of the sums, and that of the regularized
pass is the diagonal plus ``maxdiag * 2^-TIKH``, where ``maxdiag`` is taken
over ``A_jj * 2^(-2 E_j)`` of the live columns. The pivot is the diagonal of
the Schur complement before the square root. The reciprocal square root of
every pivot comes from ``gd_rsqrt`` followed by two Newton steps, which leaves
a relative error near ``2^-27``, and no divide is used.

The ``e`` row is the 41st row of the regularized pass, so forward substitution
comes out of the factorization. Back substitution runs on one MAC unit with
the solution scaled by ``2^-g``, where ``g`` is set from the smallest scaled
Tikhonov term so that the scaled solution stays below 1/2. Columns of a
neighbor that was not live get a unit diagonal and zero entries, so their
``dw`` is exactly zero, and they are left out of ``maxdiag`` and of the rank
test.

Rounding noise of the column values reaches ``dw`` amplified by up to
``2^TIKH``, so the lane mantissa sets most of the error. In the unit test the
difference between ``dw`` and a double-precision solution of the same
regularized system stays below ``2^-10.6`` of ``max |dw|``.

The rank test compares the pivot ``d_j`` of every live column in the
unregularized pass with ``D_j * 2^-PIVOT``, where ``D_j`` is the scaled
diagonal of the same column. Both carry the same row scale, so the result is
the same as on the unscaled sums. ``gd_solve_prep`` rounds each threshold up
to the next Q3.30 step, which makes ``d_j < threshold`` in ``gd_solve_post``
exactly ``d_j * 2^PIVOT < D_j``. A pivot that is not positive fails in either
pass, which also catches a column whose diagonal is zero.

Note that the columns of the basis differ in scale by many orders of
magnitude, which is why a pivot is not compared with ``maxdiag``. Relative to
``maxdiag`` the smallest pivot lies between ``2^-25`` and ``2^-35`` on
realistic drives, and no setting separates full-rank from rank-deficient
matrices. Relative to its own diagonal it is ``2^-18`` to ``2^-20`` on a
realistic drive and falls to the rounding level when the matrix is exactly
rank deficient. In the unit test the full-rank cases reach ``2^-22.4`` to
``2^-23.0`` and pass at the reset value of 24, and the low-drive rank case,
with every ``|x|^2`` in the first segment of the power table, has a pivot of
zero or below and is withheld.

Block boundaries
~~~~~~~~~~~~~~~~

The solver blocks are laid out one by one, so the values that pass between
them once per solve travel one column per cycle with the column index, and
the receiving block keeps them in registers of its own. No block port carries
a vector over all 40 columns.

.. list-table::
   :header-rows: 1

   * - Stream
     - From, to
     - Fields
     - Timing
   * - column scaling
     - ``gd_solve_prep`` to ``gd_solve_chol`` and ``gd_solve_update``
     - index, both shifts, both diagonals, threshold, keep flag, column
       exponent
     - one column per scaling step, columns 0 to 40, the last one cycle
       before ``m_done``
   * - solution
     - ``gd_solve_chol`` to ``gd_solve_update``
     - row index, ``y``
     - each row as the back substitution finds it, rows 39 down to 0, the
       last one cycle before ``m_done``

Every output of a solver block leaves a register with no logic after it.
Where an output was a function of several registers (the pick of
``gd_solve_arb``, the ready of ``gd_solve_basis``, the flag and count of the
accumulation side in ``gd_solve_coef``), the register is loaded from the next
state, so the port shows the same value in the same cycle. The glue forms the
handshake of the update job from ``m_upd_valid`` and ``m_upd_ready``.

Inputs whose first logic takes most of the cycle are registered at the port.
The store data enter ``gd_solve_prep`` (normalization and the scaled compare)
and ``gd_solve_chol`` (the scaling in the fetch) through a register, and the
read of the factorization also leaves through one, so the fetch counts a read
delay of five cycles. The preparation registers its job settings, the update
its guard and bound, and the factorization its guard, because they are
static during a solve and the bound enters a 46-bit carry chain. The update
holds each column one more cycle to meet the registered read of
``gd_solve_coef``. Together these add 4 cycles to the factorization side of a
solve and none to the accumulation.

The signal pins of each block, without clock and reset, elaborated as in the
4-chain build:

.. list-table::
   :header-rows: 1

   * - Block
     - Signal pins
   * - ``gd_solve_arb``
     - 5
   * - ``gd_solve_basis``
     - 2,186
   * - ``gd_solve_store``
     - 1,118
   * - ``gd_solve_prep``
     - 508
   * - ``gd_solve_chol``
     - 343
   * - ``gd_solve_update``
     - 281
   * - ``gd_solve_coef``
     - 285
   * - ``gd_solve_lane``
     - 342

Most pins of ``gd_solve_basis`` carry the column broadcast to the lanes,
which takes a new column every cycle of the accumulation, and most of
``gd_solve_store`` the drain of the lanes, so both stay wide.

Results and timing
~~~~~~~~~~~~~~~~~~

Every granted stream ends with exactly one pulse on ``m_res_valid``.

.. list-table::
   :header-rows: 1

   * - Code
     - Reported
   * - 1 updated
     - with the handshake of the last beat of the update job
   * - 2 low drive
     - when the stream is granted
   * - 3 rank
     - after both factorizations, when a live pivot of the unregularized pass
       is below the diagonal of its column times ``2^-PIVOT`` or a pivot of
       either pass is not positive
   * - 4 bound
     - after the update, when ``|I|`` or ``|Q|`` of a new coefficient is
       above ``s_coef_bound``
   * - 5 stale
     - when the stream is granted, or when the generation has changed by the
       time the update would be sent

The step is 1 when the update count of the active set (``s_crd_count``) is
below ``s_acq`` and ``2^-s_mu`` otherwise, and ``m_upd_count`` carries that
count plus one, saturating at 7. ``m_busy_acc`` is high from the fourth cycle
after the grant of an accumulated stream to the end of its drain, and
``m_busy_fact`` from the hand-over to the result (about 5,400 cycles, of which
about 4,400 are the two factorizations).

Grants of accumulated streams that wait for each other are 27,034 cycles
apart, which is the specification's ``t_solve``. The lookup and the check
pass the start to the basis 4 cycles after the grant, and the header item
waits up to 6 more cycles for the next 7-cycle step. The header and each of
the 3,840 samples take one step, so the last sample is taken 26,880 cycles
after the header. The done flag leaves the basis and lane pipeline 28 cycles
later, and the drain starts in the next cycle, which the fixed phase of the
two step counters makes a drain step. The drain takes a cycle to register its
start, 112 cycles of writes, and two cycles to end and hand over. The
factorization of the previous stream and the active-set read both end long
before the last sample, so neither holds the drain. In the unit test
``m_busy_acc`` was high for 27,025 to 27,031 cycles per stream, 3 cycles less
than from grant to grant, and the spread is the phase of the grant against
the step.

``gd_solve_update`` selects the column of the solution, its shift and its
exponent through a one-hot copy of the column count, so each select bit
drives one column. It checks the bound as the signs of ``bound - w`` and
``bound + w``, one carry chain each, instead of negating ``w`` and then
comparing. The 45-bit sum of the coefficient and the step is split at bit
24, and both upper sums are formed, so the lower carry only picks one.

Layout
------

The 4-chain build is laid out in blocks and parts from one configuration and
one set of constraints (``syn/config.mk``, ``syn/gd_layout.sdc``). A block is
one unit, synthesized alone and laid out whole, and its layout also writes the
unit's abstract (LEF and timing models at WC and BC). A part is synthesized
with its blocks as black boxes and laid out over their abstracts.
``gd_solve`` is a part over the solver blocks, and ``gd_top`` a part over the
other blocks and the abstract of ``gd_solve``. Every module inside a part
that is not one of its blocks is flattened into the glue of the part, the
reset stages and delay lines of the library included.

The two-input build lays out again only ``gd_regs``, ``gd_guard``,
``gd_dma``, ``gd_temp`` and ``gd_solve_arb``, whose RTL depends on the number
of observation inputs, and its two parts. Its parts place the one-input
layouts of every other block. ``gd_obs`` is not a block of the two-input
build. Its two instances differ in ``BASE`` and ``COUNT``, and a part places a
block without parameters, so one layout cannot serve both and they are
flattened into ``gd_top``.

.. list-table::
   :header-rows: 1

   * - Unit
     - One-input build
     - Two-input build
   * - ``gd_cfr``, ``gd_act``, ``gd_bank``
     - block, four times in ``gd_top``
     - one-input block, four times in ``gd_top``
   * - ``gd_cap``, ``gd_align``
     - block in ``gd_top``
     - one-input block, twice in ``gd_top``
   * - ``gd_lutb``
     - block in ``gd_top``
     - one-input block in ``gd_top``
   * - ``gd_obs``
     - block in ``gd_top``
     - flattened into ``gd_top``, twice
   * - ``gd_regs``, ``gd_guard``, ``gd_dma``, ``gd_temp``
     - block in ``gd_top``
     - block of its own in ``gd_top``
   * - ``gd_cfr_shape``
     - block laid out alone, flattened into ``gd_top``
     - flattened into ``gd_top``
   * - ``gd_solve_arb``
     - block in ``gd_solve``
     - block of its own in ``gd_solve``
   * - ``gd_solve_basis``, ``gd_solve_store``, ``gd_solve_prep``,
       ``gd_solve_chol``, ``gd_solve_update``, ``gd_solve_coef``
     - block in ``gd_solve``
     - one-input block in ``gd_solve``
   * - ``gd_solve_lane``
     - block, 128 times in ``gd_solve``
     - one-input block, 128 times in ``gd_solve``
   * - ``gd_solve_lanes``
     - flattened into ``gd_solve``
     - flattened into ``gd_solve``
   * - ``gd_solve``
     - part, in ``gd_top``
     - part of its own, in ``gd_top``
   * - ``gd_top_array``, ``gd_top_loop``, ``gd_top_update``,
       ``gd_top_control``, ``gd_top_cancel``, ``gd_top_capmux``,
       ``gd_cfr_pulse``
     - flattened into ``gd_top``
     - flattened into ``gd_top``
   * - ``gd_top``
     - part
     - part of its own

``gd_cfr_shape`` is laid out as a block of the one-input build, but no part
places it, because it is not one of the blocks of ``gd_top``. Its logic is
synthesized and laid out with the glue of ``gd_top`` in both builds. Its own
layout also routes up to M7, the platform's top layer, where the blocks of a
part stop at M6 (Routing of the parts), so its abstract could not be placed
in ``gd_top`` as it is.

The solver lanes take their two operands from ``gd_solve_lanes``, which picks
them for each lane from the column broadcast of its group, so all 128 lanes
are one module without parameters of their own and one layout of
``gd_solve_lane`` is placed 128 times.

Sign-off figures
~~~~~~~~~~~~~~~~

``make pnr`` fails unless every unit of both builds meets the requirements
below, and ``make pnr-report`` prints them for each unit with a result column
(``pass``, the misses, or ``unreadable``). A figure or report that is missing
or cannot be parsed makes the unit unreadable, which fails.

.. list-table::
   :header-rows: 1

   * - Requirement
     - Read from
   * - no negative setup or hold slack at WC and BC, each corner of
       ``CORNERS`` timed
     - slack of the final report stage, with parasitics extracted in it
   * - clock period 2713 ps, constraints identical to ``syn/gd_layout.sdc``,
       a minimum and a maximum delay on every data port
     - the layout's constraints and final SDC
   * - no unconstrained endpoint, unclocked register, loop or port without
       delay
     - the timer's setup check
   * - every net routed, no router DRC violation, no antenna violation
     - the router report after route repair, and a design rule check of the
       final layout
   * - the routed netlist proved equal to the RTL
     - the proof's exit status and report, for the netlist that the layout
       wrote from this unit's synthesis netlist

``gd_solve`` misses in both builds with 4 unconstrained endpoints, the inputs
``s_col_diag_r[32]``, ``s_col_diag_r[33]``, ``s_col_diag_u[32]`` and
``s_col_diag_u[33]`` of ``u_chol``. They are driven through buffers from
outputs that ``gd_solve_prep`` ties to 0, and its timing model has no arc to
them. They are not waived, and the report does not tell such ties apart from
a real gap, so ``make pnr`` fails on them.

The same holds for the block outputs that the timing models of ``gd_top``
give no arc (138 endpoints in the one-input build, 126 in the two-input
build). These checks were run, with the final report stage alone
(``make pnr-unit PNR_STEPS=report``), on every block and part of both
builds, and the README gives the figures and the misses.

Port timing
~~~~~~~~~~~

The ports of a block or part are timed against the clock of the registers
outside it, with input and output delays of 40 % of the cycle for setup and
5 % for hold, as in synthesis. In the chip those registers get the clock as
late as the registers inside, so a port path is timed as a path between two
registers of one tree. Before the clock tree is built, ``clk`` and the port
clock are both ideal with the same latency (``GD_CLOCK_LATENCY``, 0 unless the
unit sets it), which cancels on every port path. Once the tree is built,
``syn/gd_port_clock.tcl`` moves every port delay onto the arrival of ``clk``
at the register of median insertion delay (``-reference_pin``), at each
corner. The repair after the tree runs with these delays, and every later
stage is timed with them.

In a part, the clock tree step takes the insertion delay of each block from
its timing model (``max_clock_tree_path``, for example 932 ps in ``gd_solve``
and 520 ps in ``gd_bank`` at WC) and reaches the block's clock pin that much
earlier than the registers of the glue. It needs no setting of its own for
this. ``gd_top`` sets ``GD_CLOCK_LATENCY`` to 1,560 ps, because its tree
reaches across the die and waits for the blocks whose models carry a tree of
their own, so most registers of its glue are clocked about that late.

Routing of the parts
~~~~~~~~~~~~~~~~~~~~

The blocks route no higher than M6 (``GD_BLOCK_UNITS`` in
``syn/config.mk``), because the grid of a part drops M7 stripes onto the M6
supply pins of each block (``syn/gd_blocks_pdn.tcl``). With M7 in use inside
a block, its abstract covers M7 and the grid of the part cannot be built.

Both parts route up to M8 (``MAX_ROUTING_LAYER``). ``gd_solve`` needs M7 and
M8 for the operand and broadcast nets over the lanes, and its M8 stripes are
the supply pins of its abstract, which ``gd_top`` reaches from M9. In ``gd_top`` the nets between ``gd_cfr`` and
``gd_act`` cross the 40 um channels east to west over blocks that cover M6,
and M8 adds a horizontal layer over the blocks below the M9 stripes.

Detailed routing can leave minimum-step violations where an M8 wire jogs
across the tracks into a via, and corner and end-of-line spacing violations
on M7 beside them. In both parts a route repair follows detailed routing
(``syn/gd_route_repair.tcl``). In each round it reads the violations of the
router report, tears up every net that the report names and every net with
wire within 1 um of a violation on the same or a neighbouring layer, updates
global routing of these nets incrementally and runs detailed routing again
with the options of the flow, which writes the report anew. Nets torn up
alone came back onto the same spot, because the wires that crowd them stay.
The repair stops when the report is clean, after 4 rounds, or when more than
500 nets are named. It logs the counts of each round, and the router figure
of the layout is taken from the report it leaves. Global routing of
``gd_solve`` also keeps half of M8 free (``syn/gd_solve_fastroute.tcl``).

``gd_solve`` repairs hold with a margin of 60 ps (``HOLD_SLACK_MARGIN``). The
lanes of a chain pass their sums from one block to the next with no cell
between, and the tree reaches neighbouring lanes up to 90 ps apart, so hold
repair with no margin left these paths short at BC after routing.

Floorplan of gd_solve
~~~~~~~~~~~~~~~~~~~~~

The blocks are placed by ``syn/gd_solve_macros.tcl``, which
``syn/gd_solve_floorplan.py`` writes together with the die in
``syn/config.mk``. The 128 lanes form eight groups of 16, one for each drain
chain, in two columns each. A chain runs up the west column of its group and
down the east one, so that every lane sits next to the lane before it, and the
tail of each group ends at the bottom of the array above ``gd_solve_store``.
Both columns of a group face a 32 um channel, which holds the copy of the
columns and the operand selection of that group. The rows alternate in
orientation. The north edges of two rows, which carry chain pins, face each
other across 4 um, and the south edges, which carry most operand pins, face
each other across 16 um. A trunk of 140 um crosses the middle of the array and
carries the column broadcast of ``gd_solve_basis``, which is placed at its
west end.

``gd_solve_chol`` is placed below the array. Its inputs from ``gd_solve_prep``
enter on its west edge and its solution leaves on its north edge, so
``gd_solve_prep`` is placed 40 um to its west, and ``gd_solve_update`` and
``gd_solve_coef`` side by side in a band above it.

Floorplan of gd_top
~~~~~~~~~~~~~~~~~~~

The blocks of ``gd_top`` are placed by a plan of its own
(``syn/gd_top_plan.tcl``, sourced by ``syn/gd_top_macros.tcl`` as the flow's
``MACRO_PLACEMENT_TCL``), and the die is the size that this plan needs
(``DIE_AREA`` and ``CORE_AREA`` in ``syn/config.mk``). Its height is that of
``gd_solve``, which takes the right of the core. The plan reads the sizes of
the abstracts, so it follows a block whose size changes, and the macro
placement stops with an error if a block ends outside the core. A block listed
as turned is mirrored so that most of its pins face the side given, because
the pins of a block lie wherever its own placement put them. The macro placer
of the flow finds every block locked and leaves it in place.

.. list-table::
   :header-rows: 1

   * - Region
     - Blocks
     - Turned to face
   * - four rows on the left, chain 0 at the bottom, 80 um apart
     - ``gd_cfr``, ``gd_act`` and ``gd_bank`` of one chain from the left
       edge, 40 um apart
     - ``gd_cfr`` east, toward ``gd_act``
   * - column beside the banks, bottom
     - ``gd_temp`` and ``gd_lutb``
     - north and west, toward the channel from the banks to the solver
   * - column, 40 um above them
     - ``gd_regs``, ``gd_guard`` and ``gd_dma``
     -
   * - column, 40 um above them
     - ``gd_cap``, ``gd_obs`` on its top edge and ``gd_align`` above, one
       such stack for each observation input side by side
     - ``gd_cap`` west and north, toward the chains and ``gd_align``
   * - right of the column
     - ``gd_solve``, or the solver blocks in rows, tallest first
     -

The channels between the chain rows are wide because the read data of
``gd_bank`` leave it on all four sides and enter ``gd_act`` on all four, and
the pulse tables of ``gd_regs`` pass between the rows to every ``gd_cfr``.
The control blocks sit between the temperature table and the capture memory,
because ``gd_dma`` and ``gd_guard`` drive inputs of both with no register
between them. ``gd_obs`` sits on the edge of ``gd_cap`` that carries its pins,
because the free flag of ``gd_cap`` passes through ``gd_obs`` into the start
input of ``gd_cap`` with no register.

In the two-input build ``gd_obs`` is flattened into ``gd_top``, and
``gd_cap`` and ``gd_align`` are placed twice. The second stack stands beside
the first, so the column and the die are 397 um wider than in the one-input
build (one stack of 377 um and its 20 um channel). ``gd_solve`` ends 4 to 5 um
inside the right edge of the core in both builds, just outside its halo.
The bottom row of the column (``gd_temp`` and ``gd_lutb``) ends at the solver
edge of the wider column, so the coefficient reads from ``gd_lutb`` cross no
more than the channel to ``gd_solve``. The writes of ``gd_lutb`` into the banks
cross the column instead.

The pins are placed by the flow within the regions of ``syn/gd_top_pins.tcl``
(``PRE_IO_PLACEMENT_TCL``).

.. list-table::
   :header-rows: 1

   * - Ports
     - Edge
   * - ``s_tx_data`` and ``m_tx_data`` of chain n
     - left, beside row n
   * - ``rst_n``, ``s_tx_valid``, ``m_tx_valid``, ``slot_strobe``, ``dl_gate``
     - bottom, in the 60 um left of the column
   * - AXI, APB, observation and temperature ports, ``irq``
     - bottom, under the column
   * - ``clk``
     - bottom, in the middle of the core

``rst_n`` lies next to the handshake outputs because it reaches them through
the gates that close the ports, with no register between.
