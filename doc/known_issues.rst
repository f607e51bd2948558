Known issues
============

Every failing test, missed target, open weakness and check not yet run is
listed here with its reason. A test marked ``xfail`` in a test list runs in
``make test`` and is reported, but does not fail the run.

Open design issues
------------------

- The hill climber keeps four marked settings, fewer than MAX_RESTARTS. A
  climb that meets a fifth lock-breaking setting replaces the oldest mark,
  and that setting can be requested again after a later restart (design
  review R4-5).
- A lock loss that the partner causes during one of our moves, for example
  by its own transmit reset, still marks the setting of the move, although
  it held lock. That setting is then left out for the rest of the training
  (design review R4-7).
- A request-engine failure decided at the same slot strobe as a restart for
  another cause reaches the supervisor one cycle late and restarts the new
  attempt in its first cycle, so one event counts two restarts and failed is
  entered one restart early. It was seen on a probe bench with a silent
  partner, REQ_TIMER 0x00030008 and LOCK_TIMER 40 (the count read 2, with 38,
  39 and 41 to 43 it read 1), and with a software RESTART that takes effect
  at the engine's last expiry (two restarts, the last with cause 2 instead of
  5). The specification counts one restart for causes in one cycle.
- When the request engine's init times out in training, the engine is idle
  for one cycle before the restart and takes the climber's offered preset
  command there, as if it came from software, and then fails it. The
  specification accepts a command only in ready (or in idle from software).
  A lock loss in that cycle would mark the preset. It was seen on a probe
  bench (twice in 4,800 cycles with a silent partner) and shows at the ports
  only as STATUS bit 12 for one cycle.
- The climber counts a window as used when it issues it, and a climber window
  can wait behind a software window still in flight at the training start.
  A STOP before the software window ends leaves HCL_COUNT with one window
  that never ran. A lock loss while the window waits marks the preset,
  whose handshake has ended and at which the partner stands. The
  specification gives no instant for a window used and names only the
  handshake and the window for the mask. Both were seen on a probe bench.
- A software window still in flight at a training start can run on into
  mission when CLIMB_EN is 0 and the partner finishes quickly, so the eye
  datapath runs in mission with the background monitor off. The gating
  figure of the training list does not cover this start. Found by reading.
- The supervisor reads CLIMB_EN in every cycle, while the climber takes it
  at the training start. Clearing it during a climb ends training with the
  climber still busy, and setting it during training without the climber
  leaves training to its timer. Found by reading.
- A software request whose result arrives in the cycle a training start
  aborts it reads failed, while CNT_HSHAKE counts the handshake. The
  specification does not settle this meeting. Found by reading.
- Layout (``make pnr``) adds 192 hold buffers, against 4,390 before the port
  budget of the interface specification (Port timing), and the block has 17,566
  cells instead of 21,732. Port delays of 0 took the flops outside the block
  as clocked by the ideal edge, while the registers behind the ports see the
  clock 60 to 180 ps later through the tree; the budget puts those flops
  behind a tree of the same kind. No hold violation is left to repair: the
  192 buffers pad ``ser_tx_sym``, whose hold at the fast corner is narrow.
  The budget is a requirement on the integration, and the narrowest margin
  is 11 ps of hold on the receive inputs at the fast corner, so a partner
  that launches at the root of the clock needs delay outside the block. One constraint file serves both corners, so the inputs take
  their slow-corner minimum delay and the outputs their fast-corner one. The
  other corner of each is timed by a second pass of the sign-off script that
  hold repair does not see: a miss there stops ``make pnr`` instead of being
  repaired. A trial with the smaller value at both corners (the inputs'
  fast-corner values, and -200 and -170 ps on the outputs) kept 3,023 hold
  buffers.

Testbench weaknesses
--------------------

These were found by running the listed tests on seeds outside the lists and
at clock offsets that the lists do not use. The RTL behaves as the interface
specification says in every case, and the lines of the lists pass.

- ``lock_recovery`` with the options of its first line fails at +200 and
  -200 ppm on most seeds, the list's seed 1 at +200 ppm among them, with
  "blind preset requests 0, expected 0,2". The test counts a preset request
  as blind only if our deframer has not locked since the last restart. At
  these offsets the partner's frames come back and we relock a few cycles
  before the second blind pass's preset 2 reaches the partner, although a
  blind pass does not read lock. The test should tell blind requests by the
  request engine's pass instead.
- ``restart_in_handshake`` at +200 ppm fails on some seeds with "partner ...
  after the climber's first preset". The last frame that still carries the
  software preset request can reach the partner after the test has begun to
  watch for the climber's first preset, because the transmit side takes the
  new field only at its next bundle launch. The list runs the test at 0 and
  -200 ppm only.
- The restart count stays far below the default MAX_RESTARTS of 8 in the
  top-level and recovery tests that keep that default. With a monitor of the
  count, ``tx_reset_sweep``, ``ppm_traffic``, ``restart_causes``,
  ``restart_in_handshake``, ``retrain``, ``random_start`` and ``hs_case``
  reached at most 4 and never entered failed. Failed is tested with
  MAX_RESTARTS programmed low.
- The supervisor checker's messages print the signals after the clock edge,
  so an illegal edge into a new state reads as an edge from that state to
  itself. The assertions themselves sample before the edge.

Missed targets
--------------

No target of Bataan-LT is missed. The misses of Bataan-EQ are listed under
Bataan-EQ below.

Checks not yet run
------------------

- The equivalence check of the routed netlist runs with both clocks, so it
  does not look for pulses on clocks and resets or at the domain crossings.
  The crossings are covered by their timing constraints and the simulations.
- Only the router's own DRC runs in ``make pnr``. The stock flow's KLayout
  DRC and its LVS have not been run on the layout.
- No test checks the cycle of a background window's done pulse or of the
  fall of its busy flag (interface specification, Eye monitor). The tests of
  the background monitor check its results and its low-eye interrupt.
- The netlists run one top-level test (``hs_case`` with the presets) and the
  reset test from an unknown state, without timing. No gate-level simulation
  with delays has been run.

Bataan-EQ
---------

Every function of the plan is built. These items are open.

Open design issues:

- The DFE port is not joined to Bataan-LT. Bataan-LT would first need a
  measurement-window output to freeze the adaptation and a pause of its
  dwell counters while the DFE valid is low (design review EQ-02).
- The gear of an adaptation update is the one seen one edge before the
  update, so a fast-gear boundary or an ADAPT_GEAR write acts from the
  second update after it. The rule keeps the late APB strobe out of the step
  shift, which missed the clock by 47.6 ps at full size when the update took
  the gear of its own edge.
- The Python model's STATUS ends a mode switch one edge early: a STATUS
  read completing at e + 47 after a switch to the MLSD (e + 32 to the DFE)
  gets busy 0 from the model, where the specification and the RTL give 1. No
  generated case reads STATUS at that edge, and the bench's own switch
  prediction, which the mode tests check STATUS against, gives 1.
- The clock-gate enables of the adaptation and the monitor come from
  registers outside their gates, but the elaboration check of synthesis
  still reports every register that feeds a gate enable. The 15 reports are
  waived with their reason in ``tools/``.

Missed targets:

- Timing of the full-size block. ``make synth-beq`` on the release RTL
  misses the receive clock by 5.7 ps inside ``beq_top``, on the monitor's
  take stage (from the one-hot phase through the decision select, the
  sampled error and its clip to ``clipped_t``, 32 cells). The monitor alone
  meets at +261.7 ps and every other unit meets inside the block. The same
  monitor logic met at +60.1 ps inside the block in the run before the last
  formatting change (best figure, worst path of the block +54.1 ps) and
  missed by 5.6 ps in the run after it, so the path sits at the edge of the
  run-to-run spread of synthesis. The fix is to keep the error and clip of
  the take stage in a form that synthesis cannot slow, as the adaptation
  does with its sums, or to take the products of ``L`` and ``P`` from flops.
  The 16-lane layout meets with +553.1 ps at the slow corner.
- MLSD gain. On the 12 channels of the requirements no detector makes an
  error in 1,999,872 symbols, so the target applies to no channel. On the
  noise-stressed copy of the channels 9 records have 100 or more DFE errors
  (README, Bataan-EQ results). With ``h1`` as solved the MLSD meets the
  target on ch11 (241 errors each) and ch12 (400 against 402) and misses it
  on ch10 (133 against 129, ``gain_ch10``). With ``h1`` written as 0.5 it
  misses on all six, ch07 to ch12, by 7.6% to 30% (``gain_h05_ch07`` to
  ``gain_h05_ch12``). The seven tests that miss are marked ``xfail``. The
  channels carry almost no ISI after the partner's best preset, so a
  post-cursor in the target is made by the FFE and colours the noise like
  the target. A detector that whitens the noise (noise-predictive metrics)
  or a channel set with the partner at a weaker preset would be needed, and
  both change the plan.
- MLSD gain with adaptation running. On the same stressed records with the
  adaptation on, the MLSD makes as many errors as the DFE on ch11
  (``gain_adapt_ch11``, 247 each) and more on ch10 and ch12
  (``gain_adapt_ch10``, 132 against 129, and ``gain_adapt_ch12``, 394
  against 391). ``gain_adapt_ch09`` and ``gain_adapt_ch12`` passed with taps
  of 1/64 and the sign-sign update, and ``gain_adapt_ch10`` with taps of
  1/256 before the residual update of ``c(+1)``. All three fail now: the ch09
  record gives 98 DFE errors (MLSD 96), fewer than the 100 that the test
  needs, and ch10 and ch12 miss. The records come from fixed seeds, and
  neither their noise nor the DFE's errors depend on the MLSD metric, so
  they are not chosen again, and the three tests are marked ``xfail``.
  With ``h1`` written as 0.5 and masked, the MLSD makes 7.3% to 34% more
  errors than the DFE on every record with 100 or more DFE errors
  (``gain_adapt_h05_ch07`` to ``gain_adapt_h05_ch12``, ``xfail``). The other
  channels' records hold fewer than 100 DFE errors and have no test. The
  cause is the one above.
- MLSD gain on the receiver-ISI copy of the channels (partner at its main
  tap alone, records of 4,194,400 symbols with 1,843 to 2,356 DFE errors,
  ``make gain-rx-isi``, README, Bataan-EQ results). With ``h1`` adapted the
  MLSD makes more errors than the DFE on 9 of the 12 channels (MLSD/DFE
  1.016 to 1.166), as many on ch01 and ch02 and fewer only on ch04 (0.996).
  With ``h1`` held at 0.5 it makes more on ch01 to ch09 (1.082 to 1.395) and
  fewer on ch10 to ch12 (0.886 to 0.991), but never half of the DFE's
  errors, although every one of these records has a DFE error ratio below
  1e-3. The model test ``test_rx_isi_gain`` checks the table and is marked
  ``xfail``. The pulses of the channel set already include the channel
  generator's fixed receive FFE, which cancels the first two post-cursors,
  so the copy carries only pre-cursor ISI. The adapted ``h1`` stays between
  -0.07 and +0.01, and a held ``h1`` of 0.5 is made by the FFE, which
  colours the noise like the target, as on the stressed copy. A copy that
  also drops the generator's receive FFE would leave the post-cursors to
  Bataan-EQ, and that is a change of the plan.
- MLSD gain on the longer records of the model's gain table
  (``make gain-table``, stressed copy over 223,776 to 1,999,872 symbols,
  README, Bataan-EQ results). With the metric of the specification the MLSD
  misses the target on 17 of the 28 records that qualify: the 12 stressed
  records with ``h1`` written as 0.5 (MLSD/DFE 1.10 to 1.59) and 5 of the 10
  with ``h1`` as solved (ch05, ch06, ch07, ch11 and ch12, by 1 to 12
  errors). Every exact partial-response record meets it. The cause is the
  one above.
- The gain table does not choose the metric of the specification (difference
  in quarter y LSBs saturated at 63 y LSBs, 4 bits of the square dropped)
  but the same metric with 3 bits dropped (9-bit branch and 14-bit path
  metrics). Its rule admits no metric that misses a target which the
  provisional metric (2 bits dropped) meets. With 4 bits dropped the
  stressed ch11 record with ``h1`` as solved gives 1,084 MLSD errors against
  the DFE's 1,082, where 2 and 3 bits dropped give 1,082. On the other hand
  4 bits meet the target on the stressed ch04 record (132 each), where 2 and
  3 bits give 133. The three metrics miss on 17 records each and differ by
  0.1% in total (23,874, 23,865 and 23,896 errors with 2, 3 and 4 bits
  dropped). We keep 4 bits dropped, the narrowest of the three, because
  the two records that change move by one or two errors, well inside the
  counting noise of those records, and no metric of the table meets the
  gain target. The test ``test_chosen_metric_follows_from_the_table`` stays
  marked ``xfail``.
- The rule of half the DFE's errors (``h1`` of 0.4 or more and a DFE error
  ratio of 1e-3 or less) is checked on the model's gain table and on the
  table of the receiver-ISI copy. In the gain table it applies to five
  records: the exact partial response with ``h1`` of 0.5 at 1.9e-4 meets it
  (36 MLSD against 378 DFE errors), and the stressed ch01, ch02, ch04 and
  ch05 records with ``h1`` written as 0.5 miss it (MLSD/DFE 1.42 to 1.59).
  In the receiver-ISI table the 12 records with ``h1`` held at 0.5 qualify
  and miss it (above). The 400-word RTL records never qualify, because every
  one with 100 DFE errors has a ratio above 1e-3.

Checks not yet run:

- The Bataan-EQ coefficient proofs run at 16 lanes and FFE_POST = 2, and
  the MLSD set proof at 16 lanes (one window). The DFE proof leaves out the
  error signs and error bits, whose induction did not finish in 15 minutes;
  the DFE checker compares the error signs in simulation.
- Mutant E49 of the Bataan-EQ table is waived, not proved. It adds a load of
  the previous word's tail in the adaptation that no later word reads, so no
  test can catch it, and no equivalence proof of it has been written.
- The proof of mutant E30 of the Bataan-EQ table reads only the ACS step,
  which the row does not change, so it would pass on any copy. That the
  chained steps and the final state selection of the MLSD then make the same
  decisions is read from the RTL, not proved. A proof over the changed and
  the unchanged MLSD at 16 lanes, with the chains of both cut at every step
  and each step checked to keep the offset and the spread of the metrics,
  passed its base case, but its induction step was still undecided after
  10 minutes, and the 112-lane model was not solved.
- The mutant runner elaborates a row only in the build that its test runs,
  so it does not notice a row that refuses another shipped build.
- The draw script classes a few lines otherwise than the mutation tests
  document says. It takes the line after a bare ``generate``, or after a
  line that ends in ``begin : label``, as the rest of one statement, so that
  line gets the class of the one before, and it never offers an ``end else
  if`` line. By the document's rule, E28, E29 and E30 of the Bataan-EQ table
  are data rows and not control rows, and E06, which left the table, was a
  control row, so refill-6 would have drawn a control row of the DFE. The
  table would then hold 17 control and 23 data rows instead of 20 and 20.
  The script also offers an add-sub change inside a nested replication
  count on one line of the DFE, which no row holds. The Bataan-LT table has
  no row that the two rules class differently. The tables keep the classes
  that the script gave.
- Coverage of Bataan-EQ is measured with the top-level bench at 32 lanes
  (16 in the 16-lane build), not at the full 112 lanes, whose bench Verilator
  cannot build within a CI job. The unit benches are not part of the coverage
  runs, and neither are ``adapt_h1_limit`` and ``adapt_masked_limit``,
  whose cases the model writes at 112 lanes only. The line and two branches
  that no build reaches (a commit at an update that is no boundary, with
  ``U`` above 1, that must clamp the updated coefficient to the new limits)
  are listed in the verification notes.
- The full-size block is synthesized and timed (``make synth-beq``) but only
  the 16-lane build is laid out.
- The MSE target is measured on the monitor's sampled lanes (one lane in 16,
  7,168 samples in a 1,024-word window), the estimate that software reads.
- The noise-stressed channel copy and the exact partial-response rows are
  constructions of the reference model (``dv/eqmodel/channels.py``), not
  channels of the requirements. The receiver-ISI copy
  (``dv/eqmodel/rx_isi.py``) is the plan's, but its ADC gain keeps five
  noise standard deviations above the ISI peak. The raised noise has a
  standard deviation of about 0.27 of the main cursor, so with the peak
  alone at full scale many samples of the outer levels would clip.
- The gain figures of the receiver-ISI copy come from the model alone. The
  RTL runs 400 words of each of its 24 records in both modes (``rx_isi_*``),
  which checks agreement, not the gain.
