Gorontalo-DPD design
====================

The block is one clock domain with one synchronous reset. ``gd_top`` holds the
chain array (one ``gd_cfr``, ``gd_act`` and ``gd_bank`` per chain), the shared
units (``gd_regs``, ``gd_lutb``, ``gd_solve``, ``gd_guard``, ``gd_dma``) and one
``gd_obs``, ``gd_cap`` and ``gd_align`` per observation input. Shared widths,
fields and constants are in ``rtl/gd_defs.vh``. Common pieces are in
``rtl/lib``.

Chain pipeline
--------------

The top registers the input samples, zeroing the samples of cycles with
``s_tx_valid`` low, and runs one pipeline of three flags beside the samples
for all chains: valid, boundary (every strobe) and commit boundary. Each unit
gets the flags aligned with its own input and switches its working copy of a
setting when the flag reaches the point where the setting is used. The active
copies from ``gd_regs`` are registered near their use and are stable for a
whole slot, so this is safe.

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
   * - ``gd_act`` envelope in (neighbor transport register)
     - 85
   * - ``gd_act`` sample and neighbor samples in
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
* ``m_cmd_valid`` pulses for each accepted ``CH_CMD`` write with its chain and
  bits. A write with INIT is refused when ``s_cmd_init_ready`` is low.
* ``m_dma_valid`` pulses for each accepted ``DMA_CMD`` write. The write is
  refused when ``m_dma_ready`` is low.
* A read of chain words 3 to 10 (``CH_STATUS`` to ``CH_OBS``) raises
  ``m_stat_req`` for one cycle with the chain and word index, and the access
  completes when ``s_stat_ack`` pulses with ``s_stat_data``. A write to a
  clearable word raises ``m_stat_clear`` in the same way.
* ``s_irq_event`` carries one-cycle event pulses for the ``IRQ_STATUS`` bits.
  The COMMIT bit is made inside the register file.

gd_cfr
~~~~~~

* ``s_valid`` and ``s_data`` are the top's registered input. ``s_commit``
  marks B at ``s_data``. ``s_commit_notice`` marks B-31 at ``s_data``, and
  both appear only for commit boundaries.
* ``m_data`` is the clipped sample ``GD_LAT_CFR_DATA`` (86) cycles after
  ``s_data`` and ``m_env`` its clamped envelope ``GD_LAT_CFR_ENV`` (83)
  cycles after ``s_data``.
* ``m_clip_hit`` and ``m_ovf`` are event pulses at a fixed delay.
* The settings inputs are active copies. The unit keeps working copies of
  thresholds, windows, clip level, CFR enable and both pulse tables and
  switches each at the boundary as the interface specification states.

gd_act and gd_bank
~~~~~~~~~~~~~~~~~~

* ``s_env`` leads ``s_data`` of the same sample by ``GD_ACT_ENV_LEAD`` (3)
  cycles, and ``s_env_bnd`` and ``s_env_commit`` mark B on ``s_env``.
  ``m_data`` follows ``s_data`` by ``GD_LAT_ACT`` (7) cycles.
* ``m_rd_en`` with ``m_rd_idx`` reads the 16 branch words of one output sample
  in one cycle. ``m_rd_bnd`` is asserted with the read of sample B at every
  boundary. ``gd_bank`` applies the boundary event so that this read already
  uses the new roles, and returns the data, the active valid bit and the bank
  generation in the next cycle.
* ``m_gen`` is the bank generation used for the sample on ``m_data``.
* ``m_pwr`` is ``(y_i^2 + y_q^2) >> 16`` of the output at a fixed delay.
* ``m_roles`` is ``{last-good, shadow, active}`` and ``m_role_valid`` the valid
  bits in the same order.
* A build begins with ``s_build_start``. The bank answers with
  ``m_build_started`` or ``m_build_refused`` (a rollback is pending) within
  two cycles. Writes are taken only while the shadow is building and go to
  the shadow bank. ``s_build_done`` makes the shadow ready. ``m_build_abort``
  pulses when an accepted rollback or an invalidation ends a build.
* ``s_rollback_req`` is answered by ``m_rollback_ack`` or
  ``m_rollback_refused`` in the next cycle. ``m_swap`` and
  ``m_rollback_done`` pulse in the cycle after the boundary read.
* ``s_invalidate`` clears the three valid bits, empties the shadow, drops a
  pending rollback and increments the generation.

gd_lutb
~~~~~~~

* Jobs come from the solver (40 coefficients), the DMA (40 coefficients) and
  the init command, and run one at a time in arrival order.
* A job writes its set into the coefficient store at the chain's shadow bank,
  starts the build with the chain's bank, writes the 16 by 64 words and ends
  with ``m_bld_done``. ``m_job_valid`` reports each finished or dropped job.
  ``m_job_ok`` is low when the bank refused or aborted the build.
* ``m_bld_chain`` selects the bank that sees ``m_bld_start``, ``m_wr_en`` and
  ``m_bld_done``. The top returns that bank's started and refused pulses one
  cycle later.
* ``s_crd_req`` reads the 40 coefficients of a chain's active set in column
  order. ``m_crd_init`` is high when that set is the identity set of an init.

gd_obs, gd_cap and gd_align
~~~~~~~~~~~~~~~~~~~~~~~~~~~

* ``s_elig`` has every eligibility condition except in-flight, which
  ``gd_obs`` keeps. ``s_release`` pulses end in-flight.
* ``s_cap_live`` is the selected chain and both its neighbors live, and
  ``s_cap_commit`` and ``s_cap_roles_change`` report a commit boundary or a
  role change of the selected chain. All three are registered in the top.
* ``m_cap_start`` starts a capture with the top's streams. ``gd_cap`` records
  metadata from its inputs in the start cycle and reports ``m_done`` once
  both the references and the observation are written. ``m_free`` is high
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
* ``m_release`` pulses end in-flight for outcomes decided in the guard (stale
  at the verdict, rollback refused). The top adds bank swaps, rollbacks taking
  effect, withheld or stale solver results and failed builder jobs.
