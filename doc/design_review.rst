Design review
=============

The plan was reviewed against the customer's requirements before design
work, by working concrete cases through it. A second set of cases came from a
later reading of the plan. Rows 33 to 38 came from top-level tests written
from the specification, rows 39 to 45 from the known issues of release 1.0
and the runs that closed them, rows 46 to 52 from the review of the plan
for temperature-indexed coefficient interpolation, made in the same way
before its design work, rows 53 to 66 from the closed-loop runs, from
comparing the design with the reference model, from readings of the RTL
and the specification after them and from the layout, rows 67 and 68
from a review of the rule for the recheck after a failed verdict, and rows 69
to 71 from the review of the plan for per-carrier noise-shaped CFR, made
before its design work. Each row
gives the failing case, its severity, the change made to the plan or the
reason for none, and the test or run that covers it. A row whose test does
not exist yet says so.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - The rollback rule of the first plan lost a bank. From roles (0, 1, 2)
       a swap gave (1, 2, 0) and a rollback (0, 1, 0), after which every build
       was refused and the chain never updated again.
     - high
     - The role triple is always a permutation with a valid bit per role.
       Rollback maps (A, S, L) to (L, S, A). A second rollback is refused
       until a swap makes last-good valid.
     - ``bank_unit`` sequences and random role checks, ``top_bank_rollback``,
       permutation assertion in ``gd_bank_sva``, ``gd_bank`` proof
   * - 2
     - A chain could be picked again while its own update was still in
       flight, and the second update added the same correction twice on a
       set nobody had judged.
     - high
     - A chain is in flight from its pick until its update is swapped,
       withheld or rolled back. Every capture carries its bank generation and
       a stale capture is discarded.
     - ``obs_sched`` in-flight cases, ``solve_unit`` stale generation, the
       swap and release order in ``loop_obs1``, ``loop_case_single``
   * - 3
     - A commit written just before the strobe gave the CFR no notice. A peak
       allocated before the strobe was seen had its tail on samples after B.
     - high
     - B is the sample 32 cycles after the strobe, and stage 1 gets notice of
       B before it decides any peak whose pulse reaches B. Peaks within 31
       samples of B claim no allocator.
     - ``cfr_unit`` boundary sweep from B-40 to B+40, ``top_cfr_boundary``,
       blackout assertion in ``gd_cfr_sva``
   * - 4
     - The pulse table could be rewritten while stage 2 still read it,
       because pending cleared at the strobe.
     - high
     - Pending is held for 136 cycles after the applying strobe, until B has
       passed the output, and every shadow write is refused meanwhile.
     - ``regs_n4`` and ``top_commit_timing`` pulse-table writes in every
       cycle while pending
   * - 5
     - Repeated overrange on a chain on probation faulted the chain and left
       the bad update on air with no verdict.
     - high
     - An overrange fault on a chain on probation counts as a failed verdict
       and requests the rollback.
     - ``guard_n4_obs2`` overrange on probation; no top-level test yet
   * - 6
     - The two-input revisit budget did not close with priority picks, and
       the block exponents needed a pass of their own.
     - high
     - Sums are copied to a separate factorization store so factoring
       overlaps the next accumulation. SHARE defaults to 16. Exponents come
       from the peaks recorded in alignment pass 2.
     - ``solve_unit`` back-to-back streams with occupancy (27,030 cycles),
       revisit proofs of ``make formal``, and the 64-chain revisit runs of
       ``make loop64``, which check the measured pick time against the
       specification's
   * - 7
     - The 96-cycle latency did not close with Newton-refined square roots
       and a separate clipper and actuator.
     - high
     - Single-read reciprocal square-root tables, one carry-save tree in the
       actuator, LUT addressed from the clipper's clamped envelope.
     - latency measured in ``top_bypass_datapath`` and every other
       ``top_*`` test; synthesis timing in ``make synth``
   * - 8
     - Two damped updates from the identity set cannot reach 15 dB.
     - high
     - The updates of a set in acquisition (``SOLVE_CTRL.ACQ``, two by
       default) take a full step, so the target is kept. The result is
       compared with the least-squares solution applied with the same steps
       (row 24).
     - ``loop_obs1``, ``loop_obs2``, ``loop_obs1_undamped`` and
       ``loop_obs2_undamped``
   * - 9
     - A 64 by 64 bank is exactly 4,096 bits, which the RAM wrapper keeps in
       flops, giving 12.6 Mbit of flops at 64 chains.
     - medium
     - Each branch keeps its three banks in three 64 by 64 register-file
       macros, one per bank.
     - ``lib_ram_banked``, macro count in ``make synth``
   * - 10
     - The whole 4-chain layout is far past the quick size.
     - medium
     - Layout tries the 4-chain build and falls back to units from one
       configuration.
     - ``make pnr``, every unit laid out as a block at 4 chains,
       ``gd_solve`` as a part over the solver blocks and ``gd_top`` over the
       abstracts (README, Layout and Known issues)
   * - 11
     - The init command wrote the bank the actuator was reading.
     - medium
     - Init builds the shadow and swaps it in like an update.
     - ``lutb_unit`` init, ``top_dpd_init`` with the write assertions of
       ``gd_bank_sva`` and the ``gd_bank`` proof
   * - 12
     - A muted neighbor kept feeding crosstalk terms and captures.
     - medium
     - Neighbor data is gated by the neighbor's enable and mute, and a change
       of either during a capture aborts it.
     - ``top_chain_disable`` neighbor gating, capture abort in
       ``obs_sched``
   * - 13
     - A commit changing the envelope shift or neighbor offsets left every
       LUT indexed on another scale.
     - medium
     - Those fields are writable only while the chain is in DPD bypass, and a
       change invalidates the chain's banks.
     - ``regs_n4`` and ``top_reg_access`` CH_ENV rules, ``bank_unit``
       invalidate
   * - 14
     - At 4 chains some offsets resolve to the chain itself or to one chain
       twice, which makes every Gram matrix singular.
     - medium
     - Offsets must resolve to two distinct other chains, or the write is
       refused.
     - ``regs_n4`` and ``top_reg_access`` constrained-random offsets at 4
       chains
   * - 15
     - An image load had nowhere to wait for all beats before touching a
       coefficient set.
     - low
     - The DMA stages the 20 beats of an image and hands them to the builder
       only after every beat arrived with OKAY.
     - ``dma_unit`` and ``top_dpd_dma`` errors in mid-image
   * - 16
     - Every swap made the old active bank a valid last-good, even a bank
       never built or never judged, so a rollback could restore random RAM
       or an unjudged update.
     - high
     - The old active bank becomes last-good only when it is valid and
       judged. Otherwise the swap gives (S, A, L) and last-good keeps its
       valid bit. A rollback brings back a judged bank.
     - ``bank_unit`` never-judged swap and the image-after-update sequence,
       ``top_dpd_init`` unjudged swap
   * - 17
     - A muted neighbor zeroed three basis columns of each chain that used
       it, so every update of those chains failed the rank test.
     - high
     - Columns of a neighbor that was not live for the capture are left out
       of the solve (unit pivot, zero right-hand side, coefficient kept) and
       out of the rank test.
     - ``solve_unit`` neighbor not live
   * - 18
     - A bad update that tripped a power, clip or saturation mute was never
       observed again, so it was never rolled back, and clearing the fault
       put it back on air.
     - high
     - Such a mute on a chain on probation requests the rollback, and
       clearing the fault does not unmute until the rollback has taken
       effect.
     - ``guard_n4_obs2`` probation mute
   * - 19
     - Damping the NumPy reference the same way as the design hid a missed
       linearization target.
     - high
     - The updates in acquisition take a full step (row 24). The result is
       compared with the solution applied with full steps and, in tracking,
       with the same damped steps.
     - ``loop_obs1_undamped``, ``loop_obs2_undamped``,
       ``loop_obs1_tracking``
   * - 20
     - With the Tikhonov term added before the pivot test, an exactly rank
       deficient Gram matrix at low drive passed the test and produced an
       update.
     - high
     - The unregularized matrix is factored first for the rank test, then
       the regularized one for the solution. Each pivot is compared with its
       own column's diagonal, because the columns differ in scale by many
       orders of magnitude.
     - ``solve_unit`` rank-deficient drive in the first LUT segment

Review of the changes after the first integration
-------------------------------------------------

The changes made after every unit first ran at the top level (generation tags
on verdicts, the retry limit, acquisition steps, the clip hit in the basis,
handshake outputs in reset) were reviewed against the requirements and the
whole plan in the same way, and the RTL as it then stood was read for each
case.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 21
     - A judge pulse or rollback request reached the banks a few cycles after
       its verdict with no generation, so a verdict that met a swap, a
       rollback or an invalidation judged or rolled back the wrong bank.
     - high
     - Every judge and rollback request carries the generation it was
       decided on, software rollbacks included. The banks act only on the
       current generation, and drop and report a stale request. A request in
       the cycle of the boundary read is taken as arriving after it.
     - ``bank_unit`` (judge and rollback in, one cycle before and one after
       each of a swap, a rollback and an invalidation), ``guard_n4_obs2``
       tag of every rollback source, ``top_rollback_boundary``, the
       ``gd_bank`` proof and its named-bank assertion
   * - 22
     - An aborted chain kept its age for ever, so a chain whose every capture
       aborted held every other chain off, and the revisit proof had an
       expected counterexample.
     - high
     - An aborted chain keeps its age for two retries and is renewed at the
       third consecutive abort, with a sticky status bit and an interrupt
       cause. A retry earns no share credit, because with it a flagged or
       forced pick could follow every retry (at 4 chains and a share of 1 a
       chain was picked 17th against a bound of 16).
     - the six revisit proofs of both variants, ``obs_sched`` worst case and
       random pick-bound checks, ``revisit_bound`` assertion in every
       top-level test, ``loop_case_starved``
   * - 23
     - The bit-exact top-level tests could not trip a guard mute, because the
       reference model had none, and the mute timing was not stated.
     - medium
     - The model has the power, clip and saturation mutes and the rollback
       of a mute on probation. The specification gives the cycle of the mute
       at the output and at the neighbor feeds.
     - ``top_guard_mute``, ``top_guard_probation``, ``top_guard_random``
   * - 24
     - With the second update damped, the loop missed the 1 dB agreement
       with the double-precision solution applied in full.
     - high
     - Every coefficient set carries its update count since the init, and an
       update computed from a set in acquisition (count below
       ``SOLVE_CTRL.ACQ``) takes a full step.
     - ``loop_obs1_undamped``, ``loop_obs2_undamped``,
       ``loop_obs1_tracking``, ``solve_unit`` and ``lutb_unit`` counts
   * - 25
     - The solver took ``min(p(x), C*C)`` for a clipped sample, where the
       actuator had used the clamped envelope of the sample before the clip.
     - medium
     - The capture records each sample's clip hit and the basis takes the
       clamped envelope for it.
     - ``solve_unit`` address check of clipped and unclipped samples against
       the actuator, ``cap_unit``
   * - 26
     - The handshake outputs came from flops, so in the first cycle of a
       reset a transfer could still be offered or accepted.
     - medium
     - ``PREADY``, every AXI valid and ready output and ``m_tx_valid`` are
       gated by ``rst_n`` itself, and the constraints time the reset to those
       outputs.
     - ``reset_handshake_a`` in every top-level test, ``top_reset_traffic``,
       ``regs_n4``, ``dma_unit``
   * - 27
     - A ``DMA_CMD`` write in the first cycle after reset was refused with an
       empty queue, because the queue's ready was still low, and a write right
       behind another could be accepted and lost.
     - medium
     - The register file counts the queue entries itself.
     - ``regs_n4``, ``dma_unit``
   * - 28
     - An ``CH_CMD.INIT`` write cleared the stored metric and probation at
       once, so an update still on air after an aborted or replaced init was
       never judged against its metric.
     - high
     - The metric and probation are cleared by the swap that brings in the
       init's build, and by an invalidation.
     - ``guard_n4_obs2``, ``top_bank_rollback``, ``loop_case_init``
   * - 29
     - A rollback accepted while that chain's solve ran could let the update
       computed on the rolled-back set swap in at the next boundary.
     - high
     - The banks refuse a build start while a rollback is pending and drop a
       ready shadow when one is accepted.
     - ``bank_unit`` refusal cases, ``loop_case_rollback_solve``
   * - 30
     - An init after a converged set, or an invalidation by a shift change,
       judged the new set against the metric of the old one and rolled it
       back.
     - high
     - As row 28, and the first verdict of a new set always passes.
     - ``guard_n4_obs2``, ``loop_case_init``, ``loop_case_env_shift``
   * - 31
     - A muted neighbor's columns stayed in the solve of the chains next to
       it, and every one of their updates failed the rank test.
     - high
     - Columns of a neighbor that was not live for the capture are left out
       of the solve and the rank test.
     - ``solve_unit`` neighbor case, ``loop_case_mute``
   * - 32
     - On a chain on probation a bad update that drove the receiver to full
       scale was rolled back only a sweep later when the overrange limit was
       above the retry count.
     - high
     - The overrange count carries across a renewal, and a renewal of a
       chain on probation with overrange aborts counts as a failed verdict.
     - ``obs_sched`` overrange limits 2 to 4, ``guard_n4_obs2`` limits 2, 3
       and 5, ``loop_case_overrange``

Faults found by the top-level tests
-----------------------------------

Tests of requests that meet, of the guard's corners and of the loop's
guarantees under random settings, aborts and input gaps were written from the
specification and run on the committed sources. Each fault they reported is
listed here with its fix, including one that turned out to lie in the test.

.. list-table::
   :header-rows: 1
   :widths: 4 30 7 30 29

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 33
     - The slot counts of the guard closed at different samples. The clip hit
       came from the clipper, eight cycles ahead of the actuator output, so a
       clip of the sample leaving ``m_tx_data`` in the cycle after a strobe
       was counted in the slot that the strobe closed, and with a clip limit
       of 0 the chain was muted one slot early.
     - medium
     - The array delays the clip hit by 8 cycles so that it reaches the guard
       with the saturation flag of the same sample, and the power slot closes
       one cycle after the flag slots. The specification states the slot as
       the samples leaving from the cycle after the previous strobe to the
       strobe cycle, and the cycle in which a clear ends the mute.
     - ``guard_n4_obs2`` slot edges, ``corner_guard_edges``,
       ``corner_guard_count``
   * - 34
     - One ``CH_CMD`` write of ``ROLLBACK`` and ``CLEAR_FAULT`` on a chain
       whose rollback is refused (last-good invalid, or a rollback already
       accepted) left ``CH_STATUS.RB_REFUSED`` set. The clear was applied
       before the refusal was recorded, where the commands of one write are
       served in the order init, rollback, force, clear fault.
     - low
     - The guard clears the sticky bits of a ``CLEAR_FAULT`` only once every
       rollback request made up to it has been accepted, refused or dropped.
       The mute still ends at once.
     - ``top_meet_commands``, assertion ``a_clear_after_rollback``
   * - 35
     - An image load that replaced an adaptive update ready in the shadow
       was swapped in correctly, but ``CH_STATUS.RESULT`` stayed at updated
       instead of superseded. A rollback that cancels an init's build does
       report superseded.
     - low
     - The array pulses ``bld_replaced`` when a build starts over a ready
       shadow, and the guard sets ``CH_STATUS.RESULT`` to superseded.
     - ``top_meet_update_image``, assertion ``a_replaced_superseded``
   * - 36
     - A swap of a ready init's set between the end of a capture and its
       verdict (the strobe 4,700 to 7,900 cycles ahead of the judge) made the
       capture stale, and it was dropped without a trace. The chain's
       observation count rose, the new set stayed unjudged and
       ``CH_STATUS.RESULT`` kept the value of the previous capture instead
       of stale capture. Strobes 700 to 3,900 cycles ahead of the judge gave
       stale capture.
     - low
     - The capture was discarded at its verdict, but the swap had already
       ended the chain's in-flight state, so the status showed the old
       result. A swap or rollback ends in-flight only once the verdict
       has failed or the update has been computed, and the stale verdict
       ends the observation with stale capture.
     - ``top_meet_judge_boundary``
   * - 37
     - After a gap of ``s_tx_valid`` the first one to three valid samples of
       a chain with the CFR on and memory or neighbor terms in its set
       differed from the specification. The actuator input of an invalid
       cycle was forced to zero after the CFR, where the zero sample is to
       pass through the CFR like any other, so that the tails of nearby
       cancellation pulses reach the memory and neighbor taps of the samples
       after the gap.
     - medium
     - The valid gating of the actuator's taps is removed, so the clipper
       output of the zero sample feeds the taps. The valid flag gates only
       the output.
     - ``safety_valid_gaps``, ``safety_settings_storm``,
       ``safety_settings_storm_obs2``, ``act_unit``
   * - 38
     - In the two-input build a capture of input 1 that completed with its
       switch on and the gate open held only its first 1,446 observation
       samples. The rest of the buffer still held the previous capture,
       because input 1 stopped storing samples at about the time an export
       of input 0 reached its observation part. An update computed from
       that buffer mixes two captures.
     - none
     - No design fault. Input 1 had started a new capture that the gate
       aborted after 1,446 samples, and the export, asked for later, wrote
       the buffer as that aborted capture left it, as the Capture and DMA
       sections state (trailer ``COMPLETE`` low). The test reads the
       trailer and skips a buffer that holds a later capture. The capture
       checker asserts that an export read never meets a capture write.
     - ``safety_switch_obs2``, assertion ``read_apart_from_write``
   * - 39
     - A ``CLEAR_FAULT`` written with a rollback request waited for that
       request's answer, but went on waiting while any later request was in
       flight. A second ``CH_CMD.ROLLBACK`` completing two to four cycles
       after the clear therefore had its refusal cleared as well, and
       ``RB_REFUSED`` read zero where the specification leaves it set.
     - low
     - With a request in flight the guard clears the sticky bits in the
       fourth cycle after the write, after the answers to every request made
       up to the clear. The answer to a later request can arrive in that cycle
       at the earliest, and it still sets its bit. The bank checker asserts
       the answer time that this relies on.
     - ``top_meet_clear_rollback`` (second rollback 2, 3 and 4 cycles after
       the clear), assertion ``rollback_answer_time``
   * - 40
     - A ``CLEAR_FAULT`` written while the rollback requested by a mute on
       probation had yet to take effect cleared ``RB_REFUSED``, ``STALE`` and
       ``RENEWED``, in the design and in the reference model, where the
       specification (Guard) ignores such a clear.
     - low
     - The guard ignores a clear from the cycle of the mute's rollback request
       until that rollback takes effect or is refused, and the model ignores
       a clear that would act in the cycle of the mute or later while the
       rollback waits.
     - ``top_guard_probation``
   * - 41
     - The shift of the error stream in the aligner bounds ``|1/G|`` by the
       larger of ``|I|`` and ``|Q|`` of the inverse, which falls below
       ``|1/G|`` by up to a factor of the square root of two (at 45 degrees).
     - none
     - No design fault, because the shift counted 16 fractional bits of the
       Q6.17 inverse, so the bound carried a factor of two and never fell
       below ``|1/G|``. The bound is ``|I| + |Q|`` with 17 fractional bits,
       which never falls below ``|1/G|`` and lies at most a factor of the
       square root of two above it.
     - ``align_unit`` case at 45 degrees, ``loop_obs1`` and
       ``loop_obs1_undamped``
   * - 42
     - In the coverage run of ``safety_settings_storm_obs2`` a chain muted by
       its clip limit got a new set swapped in during the mute, which put it
       on probation. At the next strobe over the limit the model rolled the
       set back and dropped the ready shadow behind it, while the design
       swapped that shadow in. The guard requested a rollback only at the
       strobe that raised the mute, so a set brought in while the chain was
       muted stayed on air with no judgement until the mute was cleared.
     - medium
     - The guard requests the rollback of a chain on probation at every
       strobe whose counts are above a limit, whether or not the chain is
       muted already. The specification states the case in Outcome where
       requests meet.
     - ``outcome_remute_rollback``, ``outcome_remute_rollback_obs2``,
       ``safety_settings_storm_obs2`` in ``make coverage``
   * - 43
     - The builder checked the generation of an update or step job when it
       picked the job, and the bank took the start two or three cycles later.
       A rollback taking effect, a swap or an invalidation of that chain in
       between was not seen, so a set computed on the rolled-back bank could
       be built and swapped in.
     - high
     - The start carries the job's generation and a check flag (low for init
       and image). ``gd_bank`` compares it with the generation after the
       events of the cycle in which it takes the start and answers stale,
       and the builder drops the job with the stale result (``RESULT`` 5,
       ``STEP_RESULT`` 3).
     - ``bank_unit`` (starts at swaps, rollbacks and invalidations),
       ``lutb_unit`` (rollback between the pick and the start), assertions
       in ``gd_bank_sva`` and ``gd_lutb_sva``, ``gd_bank`` proof
   * - 44
     - ``gd_dma`` reported one chain in transfer, the oldest load, from two
       cycles after the ``DMA_CMD`` write. With loads of two chains queued,
       a step of the second chain could be handed over while its load
       waited, and a step could be handed over in the two cycles after the
       write.
     - medium
     - ``m_xfer`` has a bit per chain for every queued or running image or
       table load, set from the cycle its ``DMA_CMD`` write completes.
       ``gd_temp`` blocks the hand-over on the chain's own bit.
     - ``dma_unit`` (two loads of different chains queued, every load shown
       from the cycle its write completes), ``temp_unit`` (a step held behind
       its own chain's load and not behind another's), ``regs_n4``
   * - 45
     - At 8 chains the first ``CH_CMD.INIT`` written after the builder's init
       queue filled was answered OKAY and never built. The register file
       refused INIT on the queue's ready alone, which did not count an init
       still on its way to the queue.
     - medium
     - The register file counts the queue's level plus an init on its way,
       as for ``DMA_CMD``, and refuses the write with ``PSLVERR`` when that
       reaches the depth of four.
     - ``top_dpd_init_n8``, ``regs_n4`` (init written behind another into
       the last free entry)
   * - 46
     - A pending step broke the revisit bound. An adapting chain next in line
       for a pick got a step, and the pick waited for its build and a
       boundary, up to one slot. The two-input budget of 2.02 M cycles has
       about 180,000 cycles of margin against 2.2 M, less than one slot, and
       64 chains due at once would add about 130,000 more.
     - high
     - Steps run only on chains whose active ``ADAPT_EN`` is low, which the
       loop cannot track. A commit that sets ``ADAPT_EN`` drops a step that
       has not started, and a started one delays only that chain's first
       pick, by one build and one slot.
     - ``temp_revisit``, ``temp_revisit_obs2``, ``loop_case_revisit_temp``,
       ``loop_case_revisit_temp_obs2``, ``temp_adapt``, assertion
       ``a_no_step_for_adapting``
   * - 47
     - A step wiped out a queued init or image load. With the builder busy,
       ``CH_CMD.INIT`` for a chain was queued, then the chain's step became
       due with an empty shadow and queued behind it. The identity set became
       ready and the step built over it.
     - high
     - No step is handed over while the builder holds any job of the chain,
       queued, building or ready, or while a load for it is in transfer. An
       init or image load accepted by the builder drops a waiting step.
     - ``temp_meet`` (init and image load against a waiting and a started
       step), ``temp_adapt``, ``lutb_unit``
   * - 48
     - A step survived a rollback or an invalidation. A rollback was
       accepted after the step had read the set being rolled back, and its
       build started after the boundary, so the rolled-back set came back
       with the delta added. Or a shift commit invalidated the banks between
       the step's read and its build, and a set of the old basis was swapped
       in while the chain should stay in DPD bypass.
     - high
     - No step is handed over while a rollback of the chain is pending.
       Every step and update job carries a bank generation and is dropped as
       stale when the generation has changed at its start, and aborted when
       it changes during the build.
     - ``temp_meet`` (rollback and invalidation against a waiting and a
       started step), ``temp_hold``, ``lutb_unit`` and ``bank_unit`` (row
       43), assertions ``a_no_stale_start`` and ``a_no_stale_build``
   * - 49
     - An absolute step right after an init went unjudged and ended
       acquisition. On an adapting chain with a valid table, the swap of the
       identity set cleared the metric, an absolute step with update count 7
       followed, passed the first observation unjudged, and later updates
       were damped.
     - high
     - Removed with row 46, because adapting chains never step. A step keeps
       the update count of the active set, 0 after an init.
     - ``temp_revisit``, ``loop_case_revisit_temp`` (no step on an adapting
       chain), ``temp_delta`` and ``lutb_unit`` (update count kept)
   * - 50
     - A step and an image load mixed in one staging set. A step result
       waited in the image staging set while a DMA image load for the same
       chain wrote its beats there, and the next build read half of each.
     - high
     - A step reads and computes when the builder starts it and writes
       straight into the shadow's coefficient set. No step is handed over
       while a load for the chain is in transfer.
     - ``temp_meet`` (image and table load in transfer), ``temp_unit`` and
       ``dma_unit`` (row 44)
   * - 51
     - Steps were held after a rolled-back update that was not the step's
       fault. A step was built on an unjudged update, and the next verdict
       rolled back both and held the steps.
     - low
     - Removed with row 46, because chains that step have no updates.
     - none needed
   * - 52
     - A failed table load left half a point. Beats were written into the
       point as they arrived, and an error on a middle beat left the point
       half old and half new.
     - low
     - A table load is staged whole in the DMA and written into the point
       only after every beat arrived with OKAY.
     - ``temp_table`` (SLVERR and DECERR on a middle beat), ``dma_unit``
   * - 53
     - At 64 chains a chain whose verdict failed waited a whole round of
       picks for its next update (4.98 M and 3.50 M cycles in the 64-chain
       ``revisit`` runs). The guard flags a chain for a recheck with a
       one-cycle pulse, at the failed verdict and again when the rollback
       takes effect, and in both cycles the chain is still in flight. The
       scheduler took the flag only from an eligible chain, and a pick tree
       result only after its inputs had been still for its latency, so the
       flag was lost and the chain, whose age was renewed at its capture,
       queued as the youngest.
     - high
     - The observation loop holds each chain's flag from the guard's pulse
       until the chain is next picked. A pulse that comes while the chain is
       not in flight is held only when a rollback of the chain has just
       taken effect, so a chain released by a renewal with its rollback
       still pending is not picked again on the set about to be replaced.
     - ``loop_case_recheck`` and ``loop_case_recheck_obs2`` (recheck picked
       next on its input after the rollback, then updated),
       ``safety_guard_rollback_obs2`` (no pick between a renewal on
       probation and its rollback)
   * - 54
     - A strobe over a limit whose check fell in the cycle of a swap of a
       chain on probation requested the rollback with the new generation but
       left the chain on probation, because the swap took priority. If the
       rollback was refused, every later strobe over a limit requested it
       again, where a mute's request is to end probation in its cycle.
     - low
     - A mute's rollback request ends probation ahead of a swap in the same
       cycle. A failed verdict, an overrange fault or a renewal in that cycle
       is unchanged.
     - ``guard_n4_obs2`` and ``guard_n64`` (mute at a swap, refused mute
       followed by strobes over a limit), assertion
       ``a_mute_request_ends_probation``
   * - 55
     - In the coverage run, whose Verilator build starts every variable at
       random, ``temp_random_start`` saw the table port serve an export after
       a step and a load, and a step took 1,066 cycles from its start to its
       set written, against the 530 stated.
     - none
     - No design fault. Every register of ``gd_temp`` that steers the port or
       a step has a reset, and the same build failed in the same way without
       the random start, so the random stimulus of that seed was the cause.
       The port had served save, export, step and load in the cyclic order.
       The case raised its export request while a table load with long gaps
       held the port, but watched for the grant only after the load's last
       gap, so it missed the grant and a second export was served after the
       load. The step had waited behind that load, whose 40 words came with
       gaps of 95 %, while the DMA hands a load over without gaps. The case
       watches the grant from the request on. The design (gd_temp) derives
       the waits as at most 295 cycles on the port and 346 from a step's
       start to its last word written.
     - ``temp_unit`` and ``temp_random_start`` (every kind kept waiting at
       once, longest waits 294 and 344 cycles), assertions
       ``a_cyclic_order``, ``a_port_wait`` and ``a_step_compute_bound``
   * - 56
     - A ``CH_CMD.FORCE`` reached the scheduler as a one-cycle pulse, like
       the recheck flag of row 53, and was lost when the chain was in flight
       or not eligible in that cycle. Found by reading the RTL.
     - medium
     - ``gd_obs`` holds the force and the recheck flag of each chain until it
       picks the chain, and gives them back if the capture of that pick
       aborts. A commit that disables the chain, a mute, an overrange fault
       or an invalidation cancels them. The hold moved from ``gd_top_loop``
       into ``gd_obs``, and the step block moved into the eligibility that
       ``gd_top_loop`` registers.
     - ``obs_sched`` (flag held while not eligible, force held in flight, a
       held flag waiting for the share credit, a cancelled force, a flag
       given back by an abort), ``request_kept`` in ``gd_obs_sva`` and the
       ``gd_obs`` proofs, the step block assertions of ``gd_top_loop_sva``.
       No top-level test of a force exists yet.
   * - 57
     - ``gd_obs`` cleared ``CH_STATUS.FAULTED`` and the overrange count on a
       ``CH_CMD.CLEAR_FAULT`` that the guard ignored because the rollback of
       a mute was waiting. Found by reading the RTL.
     - low
     - ``gd_obs`` takes a clear one cycle late, and for a chain that was muted
       in the command cycle only if the mute has dropped.
     - ``obs_sched`` (clear ignored while the mute stays, taken when it
       drops). No top-level test of the case exists yet.
   * - 58
     - The revisit bound of the specification did not count a failed
       verdict, which adds a rollback boundary and a recheck pick to the
       interval between two updates.
     - medium
     - The specification (Scheduling) states the recheck bound ``P_r`` and
       the cycle bound with one failed verdict. At the default settings of
       64 chains the bound exceeds the target with one input and with two.
     - the recheck proofs of ``gd_obs`` at 4 chains and the recheck bound
       check of ``obs_sched``. No test of the 64-chain bound with a failed
       verdict exists yet.
   * - 59
     - The layout of ``gd_top_array`` over the abstracts of its units missed
       setup at WC by 134 ps (total -1,482 ps) on ``rst_n``. The input drove
       every register of the block through one buffer tree across a die
       about 920 um wide, into the registers of ``gd_cfr_pulse``, with 40 %
       of the cycle already spent outside.
     - high
     - ``rst_n`` reaches the registers through two register stages
       (``GD_RESET_DELAY``): one in ``gd_top``, then a last stage for each
       unit instance, for the units of each chain, for each group of chains
       and for the glue of each part, and inside the solver for each part
       and lane chain. Every register leaves reset in the same cycle. The
       handshake outputs are ANDed with ``rst_n`` and both stages, so they
       stay low until the registers have left reset.
     - ``top_reset_traffic`` and ``top_dma_reset`` (port checks against the
       delayed reset, the first access after reset), ``make gate-sim``.
       ``make pnr-unit`` of ``gd_top_array`` over abstracts of its units, on
       commit 1d6bd26: every net routed, and the worst path between
       registers of the part, from the reset stage of the chain group into
       ``gd_cfr_pulse``, met at WC with 34 ps to spare. That part missed
       setup at WC by 157 ps, worst from the input port ``s_ch_nbr_a`` into
       ``gd_act``, and hold at WC by 524 ps and at BC by 299 ps on input
       ports into the units, where the hold repair reached its buffer limit.
       The glue of ``gd_top_array`` is laid out within ``gd_top`` (design,
       Layout).
   * - 60
     - With ``ENV_SHIFT`` 3 the LUT address clamps at 0.5 of full scale,
       below the peaks of the uncut -15 dBFS OFDM signal, and the top entry
       holds the highest peaks. After two updates chain 2 of seeds 4 and 8
       improved by only 12.1 to 14.9 dB at 4 chains, and chains 22 and 62 by
       12.8 to 14.6 dB at 64 chains, with the NumPy solution in agreement,
       because both solve the same clamped basis.
     - high
     - The specification (Actuator arithmetic, LUT address) gives the rule
       for ``ENV_SHIFT`` and the value 2 for that signal, 3 with the clipper
       at 16,383 or less, and the loop tests use it. The Tikhonov term, the
       sharing of the columns, the gain normalization and the window were
       measured and are unchanged. The NumPy reference keeps a set of its
       own, because a set identified from a capture moved its figure by
       more than 1 dB at the new shift.
     - ``make loop-seeds``, ``make loop64`` (``loop_n64_obs1``,
       ``loop_n64_obs2``), ``scripts/loop_study.py``
   * - 61
     - A ``CH_CMD.CLEAR_FAULT`` that reached the guard in the cycle of the
       slot check requesting the rollback of a chain on probation was
       handled in two ways. On a chain that was muted already the guard
       dropped the mute and kept the sticky bits. On a chain that the strobe
       muted it kept the sticky bits, while ``gd_obs`` cleared ``FAULTED`` and
       the overrange count. Found by reading the RTL.
     - medium
     - The guard ignores such a clear like one that arrives while the
       rollback waits, and passes every clear it takes to the scheduler
       (``m_fault_clear``), which neither decodes the command nor watches
       the mute. This replaces the rule of row 57. The specification
       (Outcome where requests meet) gives the window in cycles.
     - ``guard_n4_obs2`` and ``guard_n64`` (every write from ``t - 4`` to
       ``t + 6``, on a chain muted or not, with the rollback accepted or
       refused), the assertions ``a_clear_at_mute_request_ignored``,
       ``a_fault_clear_taken`` and ``a_unmute_taken`` of the guard checker,
       ``obs_sched``, ``clear_fault_at_strobe`` and its two-input build.
   * - 62
     - The verdict compares ``E`` in LSB of ``CH_ERR``, where a converged
       chain reads 1 or 2. A stored ``E`` of 0 failed every later ``E`` that
       was not 0 whatever the margin, so a converged chain could be rolled
       back on the rounding of ``E`` alone.
     - medium
     - ``GUARD_MARGIN.FLOOR`` [15:8], reset 0, is the least stored value that
       the verdict uses, which fails when ``E > max(E_stored, FLOOR) *
       MARGIN``. With ``FLOOR`` 0 the verdict compares with ``E_stored``
       alone. The field is written like ``MARGIN`` and takes effect at once,
       also while a commit is pending.
     - ``guard_n4_obs2`` and ``guard_n64`` (fixed and random stored values,
       floors and margins, at the highest passing ``E`` and one above it),
       ``regs_n4`` and ``regs_n64`` (reset value, byte strobes, a write while
       a commit is pending), ``guard_floor`` and its two-input build. No loop
       test sets ``FLOOR``.
   * - 63
     - A judged chain whose new set was read in at the boundary in the same
       cycle as a slot check over a limit was muted but got no rollback
       request, while a chain already on probation had its request named
       with the new generation. The new set stayed on air on probation until
       a later strobe over a limit. Found by a top-level test written from
       the specification.
     - medium
     - A check in the cycle of a swap is taken as after the swap for the
       probation as well as for the generation, so the probation that the
       swap starts requests the rollback and ends with the request.
     - ``outcome_strobe_at_swap`` and its two-input build
   * - 64
     - The specification listed a neighbor that is disabled or muted during
       a capture as a cause of abort. Read literally, a neighbor muted
       through the whole capture aborted every capture of its neighbors,
       against row 18, and the clear of a muted neighbor's fault in
       mid-capture was not covered. Found by a top-level test.
     - low
     - The specification (Capture) states the rule of row 18: a capture
       aborts when a neighbor turns live or stops being live against its
       state at the capture start.
     - ``top_clear_fault_muted_mid_capture`` and its two-input build,
       ``top_clear_fault_mid_capture``
   * - 65
     - The specification gave no depth for the builder's queue of inits, so
       the refusal of ``CH_CMD.INIT`` could not be tested from it.
     - low
     - The queue holds four inits of any chains until the builder starts
       them, and a fifth is refused with ``PSLVERR``.
     - ``agree_init_queue`` and its two-input build
   * - 66
     - The specification gave no cycle in which an idle builder starts an
       init written in a given cycle. An init written four cycles before the
       boundary read of a commit that changes the chain's ``CH_ENV`` is built
       by the design, while the model took it as started at once and stopped
       it at the invalidation. Found by ``safety_settings_storm`` with a
       model that follows the boundary timing of the specification.
     - low
     - The specification (LUT banks) states the cycles as the design
       behaves. The banks are invalidated in cycle ``t + 2`` for the strobe
       in cycle ``t`` that applies the commit, not at its boundary read, and
       take the start of an init written in cycle ``w`` with the builder idle
       in cycle ``w + 5``, one cycle later at a boundary read. An init whose
       start comes in the cycle of the invalidation or later is built after
       it, so the init of this case is built.
     - ``safety_settings_storm`` seed 1, against a model that follows these
       cycles
   * - 67
     - Rechecks exempt from share credit let software rollbacks starve other
       chains. A chain cycles through an update swap, a ``CH_CMD.ROLLBACK``
       taking effect, a flag and an immediate pick, about 317,000 cycles a
       turn. With picks every 40,100 cycles at 64 chains, eight such chains
       keep a flag pending at every decision and the other 56 are never
       picked.
     - high
     - Each held flag keeps its class. Only a verdict recheck, raised by a
       failed verdict on the completed capture of a pick that was not itself
       a verdict recheck, is picked without share credit, ahead of the other
       flags, and it neither uses nor earns credit. Flags of rollbacks by
       software, a mute or an overrange fault still need credit, and an
       aborted verdict recheck comes back as such a flag. The specification
       (Scheduling) states P for the picks outside the verdict rechecks,
       ``P_r`` = 2 for a verdict recheck and ``P_f`` for the other flags.
     - the pick and recheck proofs of ``dv/formal`` at 4 chains, both
       variants and both share settings, with the verdict recheck, the flag
       and the force free inputs, proved with no expected counterexample,
       and the same properties in ``gd_obs_sva``. ``obs_sched`` and its
       builds with directed cases of the rule. ``sched_rollback_cycle`` and
       its two-input build, which cycle three chains through software
       rollbacks and check every wait of the others against the pick bound
   * - 68
     - The two-input revisit figure cannot hold across a failed verdict.
       Without one the two-input bound is 2.02 M cycles. A failed verdict
       waits up to one slot for the rollback boundary and another for the
       swap after the recheck, so with the recheck picked at once the bound is
       still about 2.22 M, above the target of 2.2 M.
     - medium
     - No pick rule removes the second slot. With the verdict recheck picked
       within two picks, the bound with one failed verdict is
       ``70 * 40,100 + 128 * 5,375 + 2 * 184,320`` = 3,863,640 cycles with
       one input, inside 4 M, and
       ``36 * 54,068 + 2 * 13,066 + 2 * 184,320`` = 2,341,220 with two,
       which stays a known issue. The target holds for intervals without a
       failed verdict.
     - ``loop_case_revisit_verdict`` and its two-input build at 4 chains,
       with a planted failed verdict and that chain's interval checked
       against the bound. The 64-chain runs of both variants with a planted
       failed verdict (``loop_n64_revisit_verdict_obs1`` and ``_obs2`` of
       ``make loop64``), whose intervals the measured results give
   * - 69
     - A ``COMMIT`` could be taken before the pulse synthesis was seen
       running. A carrier weight write completes in cycle ``w`` and the
       ``COMMIT`` follows at once. With registered unit outputs the
       synthesizer sees its start in ``w + 1`` and its busy flag would reach
       the register file in ``w + 2``, when the ``COMMIT`` completes without
       a hold. A strobe before the synthesis ends then loads a half-built
       pulse for a whole slot.
     - high
     - ``gd_regs`` sets ``PULSE_STALE`` in the cycle the triggering write
       completes, restarts the synthesis with a new tag on every such write
       and clears the bit only on the done that carries the latest tag. The
       ``COMMIT`` hold tests that bit in ``gd_regs`` itself.
     - ``shape_commit`` (a ``COMMIT`` in the cycle after a carrier write
       with a strobe during the synthesis, a restart, an abandoned
       synthesis), ``regs_n4`` and ``regs_n64``, the hold assertions of
       ``gd_regs_sva``
   * - 70
     - The latency spare that the plan relied on was already spent. The
       specification's segments add up to 96 cycles, so one more cycle per
       CFR stage for the complex product would give 98 and move every
       output of release 1.0.
     - medium
     - The four real products of the complex tap are made side by side in
       the stage that made two, with the conjugate of the taps before the
       peak folded into the tap select. The chain latency stays 96 cycles.
     - latency checks of every top-level test with the shape on and off
       (``shape_random`` measures it in both), ``cfr_unit``, the 64-chain
       synthesis of the complex allocators (``make synth``)
   * - 71
     - The ``COMMIT`` hold changed the behavior of release 1.0 with the
       feature off. A sequence that writes a pulse tap and ``COMMIT`` two
       cycles later with a strobe 50 cycles on would be held for about 270
       cycles and miss that strobe.
     - medium
     - The synthesis runs, and a ``COMMIT`` is held, only while the shadow
       ``CFR_SHAPE.EN`` is set. With it low a commit keeps the timing of
       release 1.0.
     - every top-level test of release 1.0 unchanged with the shape off,
       ``corner_commit_strobe`` among them, ``regs_n4`` (a pulse write and a
       ``COMMIT`` with the shape off, no hold)
