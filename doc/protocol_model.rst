Protocol models
===============

The request/status handshake is the link protocol of Bataan-LT, so it is
model-checked in Murphi before the request engine and the responder are
written. There are two models in ``dv/murphi``. The handshake model works at
the level of frames and slots and covers both link sides. The pipeline model
works cycle by cycle and covers the responder alone. Both are run by
``make model`` with Rumur and are not part of CI.

Handshake model
---------------

``blt_handshake.m`` contains two link sides, each with a request engine, a
responder and a supervisor, and one frame channel in each direction. A frame
carries the sender's request field (from its engine) and status field (from
its responder), so our requests and the partner's statuses share frames in
the same way as the specification's trailer. Each channel holds one frame. A
frame can be delivered as good or dropped, which stands for a lost frame and
for a CRC-bad frame alike.

Every responder setting either holds or breaks the frame lock of the other
side's receiver. A frame sent while the sender's setting breaks lock can only
be dropped. Preset 0 breaks lock, and preset 1 and the recovery preset hold
it. A tap step keeps the lock state of the setting it starts from. Either
side may start from a lock-breaking setting, as a driver does that keeps its
values through a reset.

Time is counted in frame slots. Each side sends exactly one frame per slot,
and a frame is delivered or dropped before the end of the slot after the one
in which it was sent. The round trip from a change of our request field to the
first status computed after the partner has seen it is therefore at most
three slots. Within those bounds every order of sends, deliveries, losses and
slot ticks is explored.

Our side (side 0) has the whole engine. It has the six states of the
specification. Blind sends hold and then the preset with the recovery index,
BLIND_SLOTS slots each. Init ignores every status for HOLD_MIN slots, then
waits for a good frame with all tap statuses not updated. Send and hold wait
as specified. The request timer is not counted. It may expire in any state
where the engine waits, after HOLD_MIN in init, so every value of
REQ_TIMEOUT is covered. A retry keeps the same level going out. After
REQ_RETRIES retries the command ends failed and the engine goes to idle.

Our supervisor is idle or training. At any time the environment can start or
restart training (into init) or stop it. The hill climber's commands are
taken in ready while the supervisor trains. The failed state, in which the
count runs on as in training but the engine stays idle, is behind the
constant ``FAILED``.

The partner side (side 1) trains throughout and serves as the other half of
the deadlock. Its engine takes no commands and only runs blind passes,
returning to idle after each, so its responder keeps only the preset edge
and the lock state of our setting. On either side a restart after a lock
failure (into blind) comes only while the other side's setting breaks lock.
Both sides start from reset, either both with a lock-breaking setting or
neither, and every mixed case is reached from these two.

Each responder has the fallback of the specification. The count is not kept
in slots. It takes two steps at slot ticks of its own choosing: first it
passes the partner's longest wait, which it may do only when every wait of
the partner's engine that began before then has ended, and then it reaches
FALLBACK_SLOTS and the fallback is made. A good frame clears the count, and
idle holds it at 0. This covers every FALLBACK_SLOTS above the partner's
longest wait and every value of the lock timer.

Sizes
~~~~~

==================  =====  ===================================================
item                value  reason
==================  =====  ===================================================
taps                1      the fallback acts on all taps alike
coefficient range   0..1   the tap can hit its maximum and its minimum
SUM_MAX             1
presets             2      one breaks lock and one holds it
recovery preset     0      equal to preset 1, told apart by a ghost
HOLD_MIN            3      equal to the three-slot round trip
REQ_RETRIES         1      one re-arm, then failure
BLIND_SLOTS         1
tap commands        INC    an increment that stands across a fallback
==================  =====  ===================================================

At these sizes a fallback meets a request of ours in flight (in send, with the
level still going out), our hold waiting for not updated, and a blind pass
of either side.

Properties
~~~~~~~~~~

- A message that the receiving state does not expect is an error: a status on
  a tap other than the requested one in send or hold, a mixed preset reply
  (some taps updated, some not), a status other than not updated in ready, a
  status in hold that differs from the reply taken in send, and a request
  field with more than one tap request or a preset with a tap request.
- Results in order: every frame carries, as ghosts, the command that produced
  the sender's last served edge and whether its statuses come from a
  fallback. A reply taken in send must belong to the engine's own command and
  never come from a fallback.
- Exactly once: the engine keeps, as a ghost, the partner coefficients implied
  by its results since its last preset. At every reported result, and in idle
  and ready unless the partner has fallen back since, they must equal the
  partner responder's coefficients. A step applied twice, a reply reported
  without a step, or a standing increment served again after a fallback breaks
  this.
- No result on a fallback: a result reported while the engine knows the
  partner's coefficients must not rest on coefficients that a fallback loaded
  and no preset has replaced since.
- Coefficients stay inside the tap limits and the sum limit, and maximum or
  minimum is set only at a limit or with the running sum at SUM_MAX. From a
  fallback until a preset is served every status is not updated, and a spent
  fallback count leaves no lock-breaking setting.
- At most one request is outstanding, and every wait of the engine has an
  armed timer. The verifier's deadlock check finds no state without a move.
- Lock both ways, as an invariant: a spent fallback count never goes with a
  lock-breaking setting. A setting that breaks lock therefore belongs to a
  responder whose count is below FALLBACK_SLOTS, and in every such state the
  count's steps stay enabled once the partner's waits end, which their timers
  always allow (and a start is always enabled from idle). So a lock-breaking
  setting can always be replaced by the recovery preset, and no state is a
  trap. This is a reachability argument with its key step checked as an
  invariant. It is not a bound on the time to recover, and it assumes no
  fairness.
- Lock both ways, as Rumur's ``liveness`` property (every reachable state can
  reach one in which neither setting breaks lock, our supervisor trains and
  our engine is ready). Rumur proves it over the whole state graph after
  exploration, which runs past five minutes with the fallback on, so the
  constant ``CHECK_LIVE`` turns it on only for the run without the fallback,
  where it fails as it should.

Run
~~~

The default configuration is the one ``make model`` runs. Each other row
sets the named constant and reproduces one counterexample below. The row
without the fallback also sets ``CHECK_LIVE``, and the first text's row also
sets ``FALLBACK_STEPS``, because that text served steps too. The default run
used Rumur's default thread count (8) and ``-O2``, the others one thread and
``-O1``, all on the shared 8-core build machine with other jobs running. The
whole ``make model``, with compilation and the pipeline model, took 228 s.

==========================  =========  =====  ==================================
configuration               states     time   result
==========================  =========  =====  ==================================
default                     9,120,374  103 s  no error (213 s in a later run)
``FALLBACK_ON`` false       30,508     3 s    liveness violated (F4)
``FALLBACK_UPDATED`` true   48,694     2 s    "status changed in ready" (F1)
``FALLBACK_STEPS`` true     1,286,265  104 s  "result taken on a fallback" (F2)
``FALLBACK_EARLY`` true     238,959    28 s   "result taken on a fallback" (F3)
==========================  =========  =====  ==================================

What it leaves out
~~~~~~~~~~~~~~~~~~

- A first two-way run at the sizes of the earlier one-way model had not
  finished after ten minutes, so this run has one tap, increment commands
  only, no receive resets, no software commands in idle and no failed state
  (which counts like training with the engine idle). The one-way checks of tap
  order, of a status on another tap, of the sum limit refusing a tap below its
  maximum, and of a partner receive reset during a handshake belong to those
  sizes and are not part of this run. The constants ``TAPS``, ``CMD_DEC``,
  ``RESETS``, ``SOFTWARE`` and ``FAILED`` restore them, with a run time that
  was not measured.
- Only our engine takes commands, and the partner's engine only runs blind
  passes. The partner's own requests to our responder are therefore not
  checked, but no guard or assignment of one direction reads the other
  direction's handshake state, and the two directions are symmetric.
- Lock is a property of the sender's setting alone. LOCK_GOOD, LOSS_BAD and
  the lock timer are not modelled, and a blind pass comes only while the
  other side's setting breaks lock. Lock lost to a burst of bad frames, and
  the blind pass it starts, are left out. The stale-status cases of a blind
  preset cut short by a restart were checked by the one-way model.
- The request timer and the fallback count are nondeterministic, so the model
  shows that every wait can end and that the deadlock can be left, not that
  either happens within a number of slots.
- Both sides share one slot clock, so the 200 ppm drift between them is not
  modelled. Drift changes only where frames fall inside a slot, which the
  free ordering inside a slot already covers.
- The READY bit, the local done, wait and mission states and the crossing to
  the transmit domain are not modelled.

Decisions
~~~~~~~~~

- The init timer starts when HOLD_MIN ends, so a REQ_TIMEOUT shorter than
  HOLD_MIN does not fail every init.
- A failed command sends the engine to idle with init not done. The
  supervisor then restarts it, or software runs init again with its next
  request.
- When the partner's receive domain is reset while our hold waits for not
  updated, the partner's statuses fall to not updated and our engine reports
  updated although the partner has lost the coefficients. This cannot be told
  from a normal reply. The partner then refuses every step with not updated
  until a preset, so our next step fails and the supervisor restarts training.
- A restart, stop or blind start in the same cycle as an accepted command ends
  that command failed at once.
- After a fallback the responder refuses tap steps, with the status left not
  updated, until a preset is served. The partner's next command then fails and
  its restart begins with a preset, which brings its knowledge of our
  coefficients back in line.
- FALLBACK_SLOTS must exceed the partner's longest wait,
  (REQ_RETRIES + 1) x REQ_TIMEOUT slots plus the round trip.

Counterexamples
~~~~~~~~~~~~~~~

The first two were found by the one-way model with HOLD_MIN no longer than
the round trip, and both are a stale not-updated status ending the initial
hold early.

- HOLD_MIN 2, restart during the blind preset. The engine is restarted into
  init while its blind preset request is on the line. A partner frame that
  was sent before the partner saw the preset, with all statuses not updated,
  arrives after HOLD_MIN and ends init. The partner's reply to the preset
  (updated on all taps) then reaches the engine in ready, where the next
  command would take it as its own reply.
- HOLD_MIN 1, restart aborting a software preset. A software preset request
  goes out, a training start aborts it, and a not-updated frame sent before
  the partner served the preset ends init. The updated reply again arrives in
  ready.

With HOLD_MIN 3 (equal to the model's round trip) the model passes. In the
block the round trip is our framer's capture, the partner's reply in its
second frame and our deframer, about five slots plus the channel delay, so
HOLD_MIN must stay above that. The reset value is 8 slots.

The fallback gave the three counterexamples below, each against an earlier
text of the specification's fallback. The first two led to the text now in
the specification's Responder section, and the third to the bound on
FALLBACK_SLOTS. Each is written as a top-level test on two link sides, A
(the part that falls back) and B (its partner). Unless stated, registers hold
their reset values, and "silent" means that none of B's frames reaches A as
a good frame.

F1. Fallback statuses reach an engine in ready (the first text, which set the
statuses to updated).

#. Both sides train. B's engine completes init and is in ready, with A's
   statuses all not updated.
#. B's frames stop reaching A (B's setting breaks A's lock) while A's frames
   still reach B. A's supervisor keeps training.
#. After FALLBACK_SLOTS silent slots A falls back.
#. Expected: A's LOCAL_COEF reads RECOVERY_PRESET, LOCAL_STS reads coefficients
   valid with all four statuses not updated, CNT_FALLBACK reads 1, and every
   frame A sends carries status 0x000 in its tap bits. B's next command is not
   answered until A has received it, and no result of B's is reported from
   A's fallback frames. With updated statuses the model failed at step 4 with
   "status changed in ready", and B's next command would take the fallback
   as its reply.

F2. A step of B's served on the recovery preset (the text that served tap
steps after a fallback).

#. B completes a preset command on A (A serves preset P), so B knows A's
   coefficients. B's engine is in ready and its request field is hold.
#. B's frames stop reaching A. Just before FALLBACK_SLOTS silent slots have
   passed, B's climber sends an increment on tap t, and its first frames are
   still lost.
#. A falls back to RECOVERY_PRESET with all statuses not updated.
#. B's frames reach A again (A's blind pass or the test releases the channel),
   and the increment arrives as a good frame whose last good request had
   hold on tap t.
#. Expected: A refuses the edge, its tap t status stays not updated and
   LOCAL_COEF still reads RECOVERY_PRESET. B's send times out
   (REQ_RETRIES + 1 timer periods, CNT_TIMEOUT advances), the command ends
   failed, and B's supervisor restarts. B's next request to A is a preset
   (blind or the climber's scan), which A serves, and steps are served again
   from then on. When the step was served, B reported updated and took A's
   setting for P plus one code, with A at RECOVERY_PRESET plus one code
   ("result taken on a fallback" in the model). The same holds for an
   increment sent after the fallback.

F3. A fallback during B's hold (FALLBACK_SLOTS below B's longest wait).

#. Program A's FALLBACK_SLOTS below (REQ_RETRIES + 1) x REQ_TIMEOUT of B,
   for example FALLBACK_SLOTS 16 with B's REQ_TIMEOUT 32 and REQ_RETRIES 3.
#. B sends a preset request, A serves it and replies updated, and B enters
   hold.
#. From B's first hold frame on, B's frames stop reaching A.
#. After FALLBACK_SLOTS silent slots A falls back and sends not updated.
#. Observed with the short count: B takes the not-updated status as the end
   of its hold and reports the preset done, although A holds
   RECOVERY_PRESET ("result taken on a fallback" in the model). This is a
   misconfiguration under the specification's bound. The test checks the
   bound itself: with FALLBACK_SLOTS at its reset value the same sequence
   must end with B's hold timing out and the command failed before A falls
   back (CNT_FALLBACK still 0 when B's CNT_TIMEOUT has advanced
   REQ_RETRIES + 1 times).

Without the fallback (``FALLBACK_ON`` false) the liveness property fails,
which is the deadlock of two lock-breaking settings: both sides start with a
lock-breaking setting, every frame in both directions is dropped, and no
blind pass can change the other side's setting. The matching test:

F4. Both sides break the other's lock.

#. Program both parts so that the preset their partner requests in its blind
   pass breaks lock, or force both drivers to lock-breaking settings, and
   start training on both.
#. Expected: each part falls back after FALLBACK_SLOTS silent slots, each
   CNT_FALLBACK reads 1, both deframers lock, and training proceeds on both
   sides (each engine completes init and the climber's preset scan).
#. With FALLBACK_CFG written 0 on both parts, neither falls back and both
   reach failed.

Two further cases need no counterexample but are easy to get wrong:

- A standing increment across a fallback. A serves B's increment edge, B's
  frames then stop reaching A with the increment still in its request field,
  and A falls back. When B's frames return with the increment, A sees no
  edge, because the last-good-request register still holds the increment.
  Nothing is applied, the status stays not updated, and LOCAL_COEF still reads
  RECOVERY_PRESET.
- A frame-good pulse in the cycle of the slot tick at which the count would
  reach FALLBACK_SLOTS clears the count and no fallback is made. A good frame
  one slot earlier makes the next fallback FALLBACK_SLOTS slots later.

Pipeline model
--------------

``blt_responder_pipe.m`` follows the responder register by register, one rule
firing per receive cycle. In the cycle of a frame-good pulse the request is
decoded, code 11 is taken as hold, the edges against the last good request
are found, and the last good request is written. In the next cycle the steps
are taken in tap order, and the coefficients, validity and statuses are
written. The magnitude sum is registered one cycle behind the coefficients,
and the headroom flags (sum plus d at or above SUM_MAX, for every running
change d that earlier taps can make) one cycle behind the sum. A tap step
reads the flag for the running change of the taps before it, so no adder
lies on the tap-order chain.

A frame-good pulse may come in any cycle at least GAP_MIN cycles after the
last one, with any request field, including several taps at once, a preset
with tap requests, and code 11. A receive reset may come in any cycle.

The model has no bypass. The sum and the flags are current for the next frame
only because good frames are at least 12 cycles apart, which the deframer
guarantees.

========  =====  ======================================================
item      value  reason
========  =====  ======================================================
taps      2      tap order and the running sum matter
range     -2..2  signed codes, so a step can raise or lower the magnitude
limits    mixed  tap 0 from -1 to 2, tap 1 from -2 to 1
SUM_MAX   2
presets   2      (1, 0) and (0, -1)
GAP_MIN   12     cycles between good frames
========  =====  ======================================================

Properties
~~~~~~~~~~

- Two cycles after every frame-good pulse, the coefficients, validity and
  statuses equal those of a reference responder that serves the whole frame
  in one step, and the number of steps applied for the frame is the same.
- Every headroom flag read by a step equals the running sum computed directly
  from the coefficients.
- Coefficients stay within the tap limits and, while valid, within SUM_MAX.
  Invalid coefficients read 0 with every status not updated.

The model has 34,273 states and runs in under a second.

With GAP_MIN 3 the model still passes, and with GAP_MIN 2 it fails with a
stale headroom flag. The 12-cycle frame spacing leaves nine cycles of margin.
No top-level stimulus can bring two good frames closer than 12 cycles, so this
limit has no test of its own.

What it leaves out: the limit and SUM_MAX registers change only by reset in
the model. A write to them in the cycle before a step is used one cycle late,
because the flags are registered from SUM_MAX.

Running the models
------------------

.. code-block:: sh

   mkdir -p build/model
   rumur --output build/model/blt_handshake.c dv/murphi/blt_handshake.m
   gcc -O2 -mcx16 -o build/model/blt_handshake build/model/blt_handshake.c -lpthread
   build/model/blt_handshake
   rumur --output build/model/blt_responder_pipe.c dv/murphi/blt_responder_pipe.m
   gcc -O2 -mcx16 -o build/model/blt_responder_pipe build/model/blt_responder_pipe.c -lpthread
   build/model/blt_responder_pipe

Each verifier exits with 1 when it finds an error and prints the trace.
