Design review
=============

The plan was reviewed four times by readers who had only the requirements
and the plan. The third review covered the changes made for the second. They worked concrete cases through it and reported the faults they could
show. Each fault is listed below with the fix that went into the
specification and the test, checker or run that covers it. Test names are
the first column of the test lists (``dv/tests/tests.list``,
``dv/tests/train.list``, ``dv/tests/recovery.list``, ``dv/tests/pair.list``,
``dv/unit/units.list``), and a row that names
``make model`` refers to the Murphi models of the request/status protocol.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - DR-01
     - A preset is requested with every tap at hold, so no tap request returns to hold and the preset status never clears. The engine times out and training restarts for ever.
     - critical
     - A preset edge sets all four tap statuses to updated until the preset bit returns to 0. The engine waits on all four taps.
     - ``hs_case`` (presets), ``make model``
   * - DR-02
     - Maximum is reported both for a step that lands on the limit and for a refused step, so the climber ends one code away from the setting it measured.
     - high
     - Updated means applied, even onto a limit. Maximum and minimum mean refused with the coefficient unchanged. The climber counts only updated replies.
     - ``hs_case`` (limits, sum), the top-level checker's status rule, ``partner_max``
   * - DR-03
     - The two sides hand over up to three frames apart. The later side sees frame loss and restarts against a partner already in mission.
     - high
     - From local done, lock loss and the training timer no longer restart. The wait counts local frame periods and exceeds the worst skew.
     - ``handover``
   * - DR-04
     - Framer gate enables driven from the receive domain either cross unsynchronized or freeze the framer mid-frame, so the mux never reaches the PCS.
     - high
     - The transmit domain decides its own gates from the captured mode. The mux switches at word 0 before the enable falls.
     - ``retrain`` with the serializer frame monitor, ``make elab``
   * - DR-05
     - A closed eye reads zero at every neighbouring setting, so the climber stalls on high-loss channels.
     - med-high
     - A closed-eye figure breaks ties at zero height. The second review changed how it is measured (R2-5).
     - ``closed_start``, ``eye`` unit test
   * - DR-06
     - hold, increment (CRC bad), increment (good): read as consecutive good frames the edge is lost, and clearing on lock loss double-applies.
     - high
     - Edges are taken against the last good frame, whose register survives bad frames, lock loss and restarts and is unknown only after a receive reset.
     - ``crc_handshake``, ``make model``
   * - DR-07
     - A receive reset leaves the toggle unchanged, can corrupt a capture in flight and load it into the driver, and leaves the responder's copy different from the driver.
     - high
     - The receive reset, carried into the transmit domain, clears the captured bundle but not the driver. The bundle is resent after either reset. Steps are refused after a receive reset until a preset.
     - ``rx_reset_sweep``, ``tx_reset_sweep``, crossing checker
   * - DR-08
     - After the ready exchange one side restarts and the other, in mission with its deframer gated, never notices.
     - high
     - During the wait a good frame with partner ready 0 returns to training. In mission a PCS link fault held for a programmable time restarts.
     - ``retrain``
   * - DR-09
     - A dwell of fixed length decides on the first hit for targets beyond about 2^-14.
     - critical
     - The dwell is a power of two tied to the target exponent. CI runs convergence at n = 10.
     - ``eye`` unit test (n = 20 window), ``eye_match``
   * - DR-10
     - Convergence within 80 windows and 250 handshakes is assumed, not counted.
     - high
     - Start step 2, last accepted direction first, and presets and partner step fixed so that the model meets the target.
     - model climb report, ``converge``
   * - DR-11
     - A background monitor with staggered stage valids keeps the gate open 62.5% of cycles.
     - high
     - The whole eye datapath advances on one 1-in-16 strobe, with settle and dwell counted in strobes.
     - ``mission_power``, ``eye`` unit test (background duty)
   * - DR-12
     - A multi-stage responder and a spacing wait push the reply into the third frame.
     - medium
     - A responder of at most two stages and one launch per frame slot, with a cycle table that leaves 7 cycles of slack.
     - ``reply_latency`` at +200 and -200 ppm

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R2-1
     - A partner preset that breaks our frame lock can never be left. The engine sends only hold and waits for a status it cannot receive, so every restart ends the same way.
     - high
     - A restart caused by lock runs a blind pass: hold, then a preset request without reading status, stepping through the presets on repeated failures. The climber skips presets marked as lock-breaking.
     - ``lock_recovery`` (a blocked preset, from power-up and mid-climb), ``climb_block`` (a blocked setting on the climb's path)
   * - R2-2
     - An asynchronous clear of the captured bundle at reset assertion can leave the load flag and sign bit set while other bits are cleared, so the driver loads an out-of-limit value.
     - high
     - The receive reset reaches the transmit domain as a synchronized level that clears the capture synchronously and cancels a pending driver load. The driver loads three cycles after capture.
     - ``rx_reset_sweep``, crossing checker
   * - R2-3
     - A free-running launch and a frame-driven launch one cycle apart collapse the toggle pulse, and a coefficient load is lost.
     - high
     - Free-running launches stop while the deframer is candidate or locked. Every frame result, good or bad, launches three cycles later.
     - crossing checker (launch spacing), every top-level test
   * - R2-4
     - A stale "not updated" ends the initial hold after one frame, and a preset 2 reply is taken as preset 0's.
     - high
     - The engine ignores status for HOLD_MIN slots after it starts sending hold.
     - ``make model``, ``restart_in_handshake`` (the model's counterexamples)
   * - R2-5
     - The closed-eye figure at the data threshold has no slope for the middle eye, so the climb can converge with the eye closed.
     - medium
     - The figure counts hits of both classes four codes beyond the edges found (after a third-review correction, R3-4), which falls as a closed eye opens.
     - ``closed_start``, ``eye`` unit test

Third review
------------

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R3-1
     - After a blind pass that does not bring lock back, the engine's init times out first, so the next restart is an engine failure without a blind pass and the recovery index stops.
     - high
     - An engine failure while the deframer has not been locked since the restart is recorded as lock not acquired, so every such restart runs a blind pass.
     - ``engine_fail_no_lock``, ``lock_recovery``
   * - R3-2
     - Two parts whose presets break lock in both directions at once: each blind preset needs the other side's broken receiver.
     - high
     - The responder falls back to RECOVERY_PRESET after FALLBACK_SLOTS slots in training or failed without a good frame.
     - ``pair_fallback``, ``pair_deadlock`` (two blocks back to back), ``fallback_held_request``, ``fallback_next_command``, ``fallback_step_refused``, ``fallback_in_hold``, ``partner_fallback``, ``make model`` (lock both ways)
   * - R3-3
     - A receive reset would load the invalid (zero) coefficients into the driver.
     - high
     - Already held by the crossing: the load flag is 0 while the coefficients are not valid. The specification now says so.
     - ``rx_reset_sweep``
   * - R3-4
     - The midpoint closed-eye figure is always 0, because a closed eye has both edges at the data threshold.
     - high
     - The two closed-eye dwells sit four codes beyond the edges found, so the figure counts the symbols within about four codes of the threshold.
     - ``closed_start``, ``eye`` unit test, ``eye_match``
   * - R3-5
     - The training timer covers about 33 windows and the local-done timer about two, so two parts that converge at different times miss each other's READY.
     - high
     - The training timer counts units of 16,384 slots and the specification states the rule for its value. The local-done timer counts slots since the last good frame.
     - ``slow_partner_done``, ``converge`` (default timers)
   * - R3-6
     - A toggle left at 1 across a transmit reset looks like a change and captures a bundle in motion.
     - medium
     - Already held by the capture side: for three cycles after reset the edge register follows the synchronizer without capturing.
     - ``tx_reset_sweep``, crossing checker
   * - R3-7
     - ``tx_mission`` is 1 while the lane is untrained, after a reset.
     - medium
     - By design: ``tx_mission`` reports the mux. ``rx_mission`` gives the supervisor's state. The specification now says so.
     - not applicable
   * - R3-8
     - The recovery index can pick a preset already marked as lock-breaking.
     - medium
     - The recovery index skips presets in the climber's lock-breaking mask.
     - ``lock_recovery``, ``restart_in_handshake``
   * - R3-9
     - HOLD_MIN has no latency budget.
     - low
     - The specification states the round trip and the rules relating HOLD_MIN, BLIND_SLOTS and LOCK_TIMEOUT.
     - ``make model`` (HOLD_MIN against the round trip)
   * - R3-10
     - The reply-latency slack is 6 cycles, not 7.
     - low
     - The cycle table is corrected.
     - ``reply_latency`` at +200 and -200 ppm

Protocol model of the fallback
------------------------------

Faults that the handshake model found in earlier texts of the responder's
fallback.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - PM-1
     - The fallback set every tap status to updated. The partner's engine in ready sees updated, and its next command takes the fallback as the reply to a request that was never served.
     - high
     - The fallback leaves every status not updated.
     - ``make model``, ``fallback_next_command``, ``fallback_held_request``
   * - PM-2
     - A tap step that reaches the responder after a fallback is served from the recovery preset. The partner reports the step from the setting it knows and its climber records a wrong offset.
     - medium
     - From a fallback until a preset is served, tap edges are refused with the status left not updated. The partner's command times out and its restart begins with a preset.
     - ``make model``, ``fallback_step_refused``, responder checker (``a_no_step_until_preset``)
   * - PM-3
     - With FALLBACK_SLOTS below the partner's longest wait, the fallback's not-updated statuses end a hold that waits after a served request, and the partner reports the request done on the recovery preset.
     - medium
     - The specification bounds FALLBACK_SLOTS below by (REQ_RETRIES + 1) x REQ_TIMEOUT slots plus the round trip. The reset value is far above it.
     - ``make model``, ``fallback_in_hold``


Fourth review
-------------

The fallback and the climber's marked settings were reviewed by a reader who
had only the requirements and the change to the specification.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R4-1
     - The fallback reports updated, which answers a partner request that was never served, so the partner takes the recovery preset for the setting it asked for.
     - high
     - The fallback leaves the statuses not updated (the same fault as PM-1).
     - ``fallback_next_command``, ``make model``
   * - R4-2
     - The count is held at 0 outside training and the supervisor reaches failed first, so the deadlock still ends in failed.
     - high
     - The count runs through restarts and in failed. The default FALLBACK_SLOTS of 1,024 lies between four and nine restart periods of the default timers, so the fallback comes in training. The first default of 1,536 slots lost this race in the two-part test.
     - ``pair_fallback`` (default timers and MAX_RESTARTS 15)
   * - R4-3
     - The lower bound named the partner's blind pass, so a part whose own receiver alone is broken falls back before its own blind passes over the presets are done.
     - medium
     - FALLBACK_SLOTS must exceed four restart periods and the partner's longest wait.
     - ``partner_fallback``, ``lock_recovery``
   * - R4-4
     - The recovery preset is loaded without a limit check and can lie outside limits that software lowered.
     - medium
     - None in hardware. It is loaded as programmed, like the presets, and the specification requires software to program it inside the limits.
     - top-level checker (driver limits)
   * - R4-5
     - Four marked settings are fewer than MAX_RESTARTS, so a fifth lock-breaking setting makes the oldest one requested again.
     - medium
     - None. Listed in the known issues.
     - ``climber`` unit test (replacement of the oldest)
   * - R4-6
     - A step answered maximum or minimum was not applied, yet it was marked, and the setting that really broke lock stays unmarked.
     - medium
     - A refused step no longer counts as requested, so the mark goes to the farthest setting applied or in flight.
     - ``climber`` unit test
   * - R4-7
     - A lock loss caused by the partner (its transmit reset) during our move marks a setting of ours that held lock.
     - low
     - None. Listed in the known issues.
     - not covered

Bataan-EQ plan review
---------------------

The plan of Bataan-EQ was reviewed by a reader who had only the requirements
and that plan. Test names are the first column of ``dv/tests/beq_tests.list``
and ``dv/unit/beq_units.list``.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EQ-01
     - With white noise, an exact 1 + 0.3D target and the squared metric, a whole-record Viterbi makes 0.50 to 0.83 of the DFE's errors, and the absolute-difference metric makes more errors than the DFE. A target of half the DFE's errors everywhere cannot be met.
     - high
     - The squared metric is fixed. The gain target applies where the DFE has 100 or more errors, and asks for half only where h1 is 0.4 or more and the DFE error ratio 1e-3 or less. It is measured with h1 as solved and with h1 written as 0.5.
     - gain table of the reference model (``make test-beq-model``), ``gain_*`` tests
   * - EQ-02
     - Bataan-LT has no measurement-window output and no valid input, so behind the DFE port it would let the adaptation move during its dwells and count invalid words as data.
     - high
     - The DFE port keeps Bataan-LT's format, and joining the two blocks is left to later work with its own review.
     - none in this block
   * - EQ-03
     - Holding the data valid low for the latency difference on a switch from MLSD to DFE loses twice the words it counts.
     - medium
     - The switch from MLSD to DFE keeps the valid high and drops exactly the words that the DFE path passed, and counts them in DROP_COUNT.
     - ``mode_switch``, ``mode_switch_gap``, the top-level checker's word count
   * - EQ-04
     - A frozen, gated integrator cannot take a software write without breaking the power target, and three writes with a one-word update period leave words with new taps and old L and h1.
     - medium
     - Coefficients are written into shadow registers and loaded together by a commit, which is a set boundary of its own: every written coefficient loads its active register and its integrator at the commit edge and wins over an update of it at that edge. The commit opens the adaptation's clock gate for that one cycle.
     - ``commit``, ``set_change``, ``adapt_commit`` (a commit during adaptation, one while frozen, one at an update edge of the committed coefficient and one at a boundary), ``power_freeze`` (gate enables 0% while frozen, open at the commit edge), the unit test ``beq_adapt`` (loads meeting updates and boundaries)
   * - EQ-05
     - An add, a compare and a 4:1 select of 17-bit metrics take about 2.2 ns at the slow corner, over the 2,108 ps period, and two stages a step would miss the latency.
     - medium
     - Branch terms a stage ahead and metrics as narrow as the model allows. One ACS stage was synthesized alone before the MLSD was written, with compare signs from a carry-save form, and met. At full size the clipped distances (8 bits in quarter y LSBs) are registered and squared in the step, and the metrics are held modulo 1,024 with a plain compare, because the carry-save compare missed once the square moved into the step.
     - synthesis of one ACS stage alone (+26.9 ps, +324.0 ps with the 8-bit distance) and of the whole block (``make synth-beq``, MLSD +98.8 ps alone and +57.1 ps in the block at 112 lanes)

The reference model later showed that the restated gain target still fails
on the plan's channel set. The channels carry almost no ISI after the
partner's best preset, so no detector makes an error on them, and on a
noise-stressed copy the FFE makes the target's post-cursor from the noise as
well, so the MLSD makes more errors than the DFE. The figures and the open
item are in the known issues.

Revision: coefficient formats and sign-error adaptation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The adaptation target was missed with taps of 1/64, whole-LSB ``L`` and
``P`` and sign-sign LMS, so the plan moved to taps of 1/256, ``L`` and ``P``
with two fraction bits, sign-error LMS and a second MLSD gain measurement on
a receiver-ISI copy of the channels. The revised plan was reviewed the same
way.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EQ-06
     - On the receiver-ISI copy with the outer level at three quarters of full scale, a main cursor of 16 and one post-cursor of 8 give 72 on (+3, +3), clipped to 63 on one sample in 8, so the DFE errors and the LMS error would measure clipping. A starting ``L`` above 1.5 times the channel's level gives sign-error LMS no drift in ``L``.
     - high
     - The copy's ADC gain is set from the peak of the received signal, with a clip rate of at most 1e-6, and its tests commit a starting ``L`` from that gain. The specification states the range of starting ``L`` from which the adaptation converges (Adaptation, Starting L).
     - clip rate of the copy on the model (``make gain-rx-isi``), ``adapt_l_low`` and ``adapt_l_high`` (adaptation from both ends of the range)
   * - EQ-07
     - 100 DFE errors cannot resolve "at most half": an MLSD at a true ratio of 0.45 reads 51 or more errors about one time in eight.
     - medium
     - At least 1,000 DFE errors on records of 2^22 symbols or more, run on the bit-exact model, with a 400-word slice of every record run on the RTL against the model. The frozen ``h1`` = 0.5 setting also runs on the copy.
     - gain table of the copy (``make gain-rx-isi``), ``rx_isi_ch01`` to ``rx_isi_ch12`` and ``rx_isi_h05_ch01`` to ``rx_isi_h05_ch12``
   * - EQ-08
     - A limit written below the coefficient in use leaves the set outside its limits until the next boundary, and a committed value beyond its limit loads as written.
     - medium
     - Limits are shadowed and load with the commit or coefficient reset. At that edge every adapted coefficient of the new set is clamped to the limits in force and flagged. The formal check of the limits later found a masked coefficient whose integrator had run ahead of its value at U of 2 or more, so a boundary after a commit loaded a value beyond the new limit. The commit now clamps every integrator as well (Coefficient set, Limits).
     - ``adapt_limit_below``, ``adapt_commit_beyond``, ``adapt_commit_beyond_update``, ``adapt_masked_limit`` (integrators ahead of their values at two commits), ``limit_commit`` (four builds), the top-level checker's limit property in every top-level test; no formal proof yet (known issues)
   * - EQ-09
     - At phases 14 and 15 the pre-cursor regressors of the last two lanes need lanes 0 and 1 of the next word, and a model written from the same text would agree with an RTL that took them from the current word.
     - low
     - The specification names the next word's lanes 0 and 1, taken one word later as the FFE takes them.
     - ``adapt_phase_edge`` (a record whose lanes 0 and 1 alternate in sign from word to word, so the two choices differ), the unit test ``beq_adapt`` at phases 14 and 15

Revision: the regressor of ``c(+1)``
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Sign-error LMS on ``x(k - 1)`` still missed the adaptation target on 6 of
the 12 channels, and LMS on a saturated error value on 8, so ``c(+1)`` now
adapts on the residual ``r = 8·x(k - 1) - L·a(k - 1)`` while ``h1`` adapts,
and on ``x(k - 1)`` while ``h1`` is masked. The change was reviewed the same
way, from the requirements, the plan and a note of the change.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 34 18

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - EQ-10
     - ``h1`` held at a limit rather than by its mask bit stops taking its updates just as a masked ``h1`` does, but ``c(+1)`` stays on the residual. With a pulse of 16·[1, 0.75, 0.25, 0.08] codes, noise of 1.5 codes and an upper limit of 0.5 on ``h1``, ``c(+1)`` settles at -0.197 instead of -0.244 and the MSE is 3.8 dB above that of the plain regressor.
     - high
     - ``c(+1)`` takes the sum on ``x(k - 1)`` while ``h1`` is held, by its mask bit or with the integer part of its integrator at either of its limits in force at the update edge (Adaptation, Held h1). The select compares registers only, and on the model it did as well as a select that also waits for the direction of the update of ``h1``. On the reviewer's pulse at an outer level of 16 codes the residual left ``c(+1)`` at -54 against -61 with ``h1`` masked (0.19 dB) at an upper limit of 0.5, and drove it to its own limit (14 dB) at a lower limit of 0.78. With the select both runs end where a masked ``h1`` does (``make adapt-study``).
     - ``adapt_h1_limit`` (``h1`` at an upper limit, free, then at a lower limit, never masked, every coefficient compared with the model at every edge), the model tests of the select
   * - EQ-11
     - The note of the change did not say which ``L`` forms ``r``. The ``L`` of word ``n`` and the integrator's ``L`` at the update edge can differ by up to 4 quarter LSBs in the fast gear, so a model written from the note could differ from the RTL.
     - medium
     - The specification states that ``r`` takes the ``L`` of the word's own set (Adaptation, Regressors), which the RTL forms ahead of the DFE port.
     - every adaptation case (``adapt_ch01`` to ``adapt_ch12``, ``conv_ch01`` to ``conv_ch12``) compares each coefficient with the model at every edge
   * - EQ-12
     - The note's budget line formed ``r`` as "8x minus L or 3L by the sign of a(k-1)", which is wrong for three of the four amplitudes (a = -1, x = -16, L = 128 gives r = 0, not -256).
     - low
     - The specification gives the formula, and the RTL selects ``L`` or ``3L`` by the magnitude and adds or subtracts by the sign.
     - the unit test ``beq_adapt`` and the adaptation cases
   * - EQ-13
     - On the first valid word after reset or after invalid words, lane 0's ``x(k - 1)`` is a zero sample while ``a(k - 1)`` is the held decision, so ``r`` is ``3L`` (384 at the reset ``L``) where the old regressor gave 0, a bias of one update in 16 phases after each gap.
     - low
     - On the first valid word after reset or after invalid words, lane 0 adds 0 to the sums of ``c(+1)`` and ``h1`` (Adaptation, Regressors). Its terms of the other post-cursor taps are 0 already.
     - ``adapt_gap_lane0`` (the first valid word after reset and after 7 of 9 gaps at phase 0, U 1, every coefficient compared with the model at every edge), ``adapt_gap``, the model test of the lane
