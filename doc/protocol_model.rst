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

``blt_handshake.m`` contains two link sides, each with a request engine and a
responder, and one frame channel in each direction. A frame carries the
sender's request field (from its engine) and status field (from its
responder), so our requests and the partner's statuses share frames in the
same way as the specification's trailer. Each channel holds one frame. A frame
can be delivered as good or dropped, which stands for a lost frame and for a
CRC-bad frame alike.

Time is counted in frame slots. Each side sends exactly one frame per slot,
and a frame is delivered or dropped before the end of the slot after the one
in which it was sent. The round trip from a change of our request field to the
first status computed after the partner has seen it is therefore at most
three slots. Within those bounds every order of sends, deliveries, losses and
slot ticks is explored.

The engine has the six states of the specification. Blind sends hold and then
the preset with the recovery index, BLIND_SLOTS slots each. Init ignores every
status for HOLD_MIN slots, then waits for a good frame with all tap statuses
not updated. Send and hold wait as specified. A command comes from the hill
climber in ready or from software in idle, and a software command in idle runs
init first unless init has completed since the last restart. The environment
can at any time restart the engine into init or into blind, stop it, or reset
the receive domain of either side. A receive reset sends that side's engine
to idle with recovery index 0, and leaves its responder with the last request
unknown and the coefficients invalid until a preset is served.

The request timer is not counted. It may expire in any state where the engine
waits, after HOLD_MIN in init, so every value of REQ_TIMEOUT is covered,
including values shorter than the round trip. A retry keeps the same level
going out. After REQ_RETRIES retries the command ends failed and the engine
goes to idle.

Sizes
~~~~~

=================  =====  ====================================================
item               value  reason
=================  =====  ====================================================
taps               2      a reply on the wrong tap can be seen
coefficient range  0..1   each tap can hit its maximum and its minimum
SUM_MAX            1      a step can be refused by the sum with the tap below
                          its maximum
presets            2      a reply to one preset can be taken for another's
HOLD_MIN           4      longer than the three-slot round trip
REQ_RETRIES        1      one re-arm, then failure
BLIND_SLOTS        1
=================  =====  ====================================================

Properties
~~~~~~~~~~

- A message that the receiving state does not expect is an error: a status on
  a tap other than the requested one in send or hold, a mixed preset reply
  (some taps updated, some not), a status other than not updated in ready, a
  status in hold that differs from the reply taken in send, and a request
  field with more than one tap request or a preset with a tap request.
- Results in order: every frame carries, as a ghost, the command that produced
  the sender's last served edge. A reply taken in send must belong to the
  engine's own command, never to an earlier one.
- Exactly once: the engine keeps, as a ghost, the partner coefficients implied
  by its results since its last preset. At every reported result, and in idle
  and ready, they must equal the partner responder's coefficients. A step
  applied twice, or a reply reported without a step, breaks this.
- Coefficients stay inside the tap limits and the sum limit, and maximum or
  minimum is set only at a limit or with the running sum at SUM_MAX.
- At most one request is outstanding, and every wait of the engine has an
  armed timer. The verifier's deadlock check finds no state without a move.

Run
~~~

The model has 3,031,272 states and runs in about 20 seconds on 8 threads
(2 minutes of processor time), with no error.

What it leaves out
~~~~~~~~~~~~~~~~~~

- Only our engine takes commands. The partner's engine and our responder are
  in the model, but the partner's engine stays idle. With both engines active
  the state space is the product of the two directions, and the run had not
  finished after five minutes. No guard or assignment of one direction
  reads the other direction's state, so every run of the two-way model,
  restricted to one direction, is a run of this model, and the two directions
  are symmetric. Every property above is a property of one direction, so the
  one-way run covers it.
- The request timer is nondeterministic, so the model shows that every wait
  can end and that waits are timed, not that a handshake always completes
  within a number of slots. A progress check over a quiet period (no
  restarts and no resets) runs past five minutes, so it is left out.
- Both sides share one slot clock, so the 200 ppm drift between them is not
  modelled. Drift changes only where frames fall inside a slot, which the
  free ordering inside a slot already covers.
- The READY bit, the supervisor's own states and the crossing to the
  transmit domain are not modelled.
- A receive reset of the partner during a handshake is marked in a ghost, and
  that command's result is not checked against the partner's coefficients
  (see below).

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

Counterexamples
~~~~~~~~~~~~~~~

Both were found with HOLD_MIN no longer than the round trip, and both are a
stale not-updated status ending the initial hold early. Each is a top-level
test case.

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
limits    tap 0 -1..2, tap 1 -2..1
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
