Bataan-LT interface specification
=================================

Bataan-LT trains one 106 Gb/s PAM4 lane. It exchanges training frames with
the link partner, tunes the partner's 4-tap transmit FFE through
request/status handshakes, serves the partner's requests against the local
transmit FFE, and hands the lane to the PCS when both sides are trained.
This document is the reference for the ports, the frame, the handshake rules,
the registers and the reset behaviour. Verification is written from it.

The localparam include files in ``rtl/include`` carry every width, code,
state and register offset given here. Where a number appears in both, the
two are the same by construction and a lint or test failure shows otherwise.

Clocks and resets
-----------------

There are two clock domains.

========  ==========  ===========================================================
domain    clock       content
========  ==========  ===========================================================
receive   ``rx_clk``  deframer, eye monitor, request engine, responder, hill
                      climber, supervisor, registers (APB3), bundle launch
transmit  ``tx_clk``  framer, PRBS31 generator, transmit mux, bundle capture,
                      driver coefficient registers
========  ==========  ===========================================================

Both clocks run at 474.3 MHz nominal (2,108 ps), and ``tx_clk`` may be up to
200 ppm away from ``rx_clk`` in either direction. Each domain has its own
active-low asynchronous reset. A reset is asserted asynchronously and
released inside the block through a two-flop reset synchronizer, so the logic
leaves reset on the second rising edge after the pin rises. A reset pulse must
be at least four cycles of both clocks long.

Ports
-----

``blt_top`` has two build parameters and the ports below. Lane ``l`` of a
word occupies bits ``[2l+1:2l]`` of a symbol bus and bit ``l`` of a bit bus,
and lane 0 is first in time.

==================  =====  =====  ======  ====================================================
port                dir    width  domain  description
==================  =====  =====  ======  ====================================================
``rx_clk``          in     1      rx      receive parallel clock
``rx_rst_n``        in     1      rx      receive reset, active low
``tx_clk``          in     1      tx      transmit parallel clock
``tx_rst_n``        in     1      tx      transmit reset, active low
``test_en``         in     1      --      forces every clock-gate enable on (scan), 0 in use
``afe_dec``         in     224    rx      PAM4 decisions, level index 0 to 3 per lane
``afe_err``         in     112    rx      error-slicer bits, 1 when the sample is above the
                                          threshold given by ``afe_dac_code``
``afe_cdr_lock``    in     1      async   CDR lock, synchronized inside
``pcs_link_fault``  in     1      async   PCS link fault, synchronized inside
``afe_dac_code``    out    7      rx      error-slicer threshold, two's complement, registered
``psel``            in     1      rx      APB3 select
``penable``         in     1      rx      APB3 enable
``pwrite``          in     1      rx      APB3 write
``paddr``           in     12     rx      APB3 byte address, bits [1:0] ignored
``pwdata``          in     32     rx      APB3 write data
``prdata``          out    32     rx      APB3 read data
``pready``          out    1      rx      APB3 ready, low while the receive domain is in reset
``pslverr``         out    1      rx      APB3 error
``irq``             out    1      rx      level interrupt, registered
``rx_mission``      out    1      rx      supervisor is in mission mode
``pcs_tx_sym``      in     224    tx      gray-coded PCS symbols
``ser_tx_sym``      out    224    tx      gray-coded symbols to the serializer, registered
``drv_cm2``         out    7      tx      driver c(-2), two's complement, registered
``drv_cm1``         out    7      tx      driver c(-1)
``drv_c0``          out    7      tx      driver c(0)
``drv_cp1``         out    7      tx      driver c(+1)
``drv_load``        out    1      tx      one-cycle strobe in the first cycle of changed driver values
``tx_mission``      out    1      tx      ``ser_tx_sym`` carries PCS symbols
==================  =====  =====  ======  ====================================================

==================  =======  ======================================================
parameter           default  legal values and meaning
==================  =======  ======================================================
``BG_MONITOR``      1        0 or 1, background eye monitor built
``CM2_SEARCH``      1        0 or 1, hill-climber search of c(-2) built
==================  =======  ======================================================

Any other value stops elaboration with an error naming the parameter. The
responder always serves all four taps whatever the build.

Port timing
-----------

Every data port is timed against the clock of its domain in the port table:
``afe_dec``, ``afe_err``, the APB3 ports, ``afe_dac_code``, ``irq`` and
``rx_mission`` against ``rx_clk``, and ``pcs_tx_sym``, ``ser_tx_sym``, the
driver ports and ``tx_mission`` against ``tx_clk``. The resets,
``afe_cdr_lock``, ``pcs_link_fault`` and ``test_en`` carry the input delays
of their domain too, although their paths are cut (they are asynchronous or
static). Times are in ps after the rising edge of the clock at the block's
clock pin.

The flops on the far side of every data port are clocked from the same source
as the block, through a clock tree of the same kind as the block's own, so
they see the edge later than the clock pin by the tree's insertion delay. That
delay is longer at the slow corner than at the fast one, so the budget is given
for each corner. The integrator must meet, at each corner:

==================================================  =========  =========
outside the block, for every data port              fast (BC)  slow (WC)
==================================================  =========  =========
clock latency of the flop at the far side, ``rx``   80 to 105  140 to 185
clock latency of the flop at the far side, ``tx``   55 to 95   110 to 175
clock-to-Q of a launching flop, at least            30         65
hold time of a capturing flop, at most              15         30
wire between that flop and the port, at least       0          0
logic and wire after its clock edge, with its       632        632
clock-to-Q or its setup, at most
==================================================  =========  =========

The latencies are those of the block's own tree with some room: in ``make
pnr`` its registers see ``rx_clk`` 86 to 103 ps after the pin at the fast
corner and 155 to 183 ps at the slow one, and ``tx_clk`` 64 to 73 ps and 121
to 136 ps (an earlier layout had ``tx_clk`` up to 92 and 173 ps). The
clock-to-Q is that of the fastest flop of the library at the least load and
slew, and the hold time that of the library's flop at the clock slews of such
a tree, about 40 ps. The 632 ps are 30% of the period, the share that each
side of a port has had from the start.

From these the block takes the port delays below. An input delay is the time
at which the input changes (minimum) or has settled (maximum). A minimum
output delay of ``-d`` means that the output must not change before ``d``
after the edge, which the block guarantees. A maximum output delay ``d`` means
that the output must be valid ``d`` before the next edge.

================================  ==============  ==============
port delay                        receive         transmit
================================  ==============  ==============
input, minimum, fast / slow       110 / 205       85 / 175
input, maximum                    817.4           807.4
output, minimum, fast / slow      -120 / -215     -110 / -205
output, maximum                   552.4           577.4
================================  ==============  ==============

An input changes no earlier than the least latency, clock-to-Q and wire of its
corner, and settles no later than the greatest latency of either corner plus
the share. An output must hold past the greatest latency of its corner plus
the hold time, and must be valid the share before the least latency of
either corner. The maximum delays therefore hold at both corners.

One constraint file (``syn/blt_top.sdc``) serves both corners, and a minimum
delay has a value for each. Taken at both corners, the smaller value would
time the inputs at the slow corner against a partner as early as at the fast
one, and the outputs at the fast corner against a partner as late as at the
slow one, and hold repair would buffer nearly every port for cases that a
tree of the same kind does not produce. The file therefore gives the inputs their slow-corner value and the
outputs their fast-corner one. Each flatters the other corner, so sign-off in
``make pnr`` times the ports again at each corner with that corner's own
minimum delays and fails on any negative hold slack there.

A partner that does not meet the budget needs delay outside the block, on the
data or on its clock. The narrowest margin in ``make pnr`` is 7 ps of hold on
the receive inputs at the fast corner, so a front end that launches
``afe_dec`` and ``afe_err`` at the root of ``rx_clk``, with no tree of its
own, does not meet it.

Symbols and the training frame
------------------------------

Levels and gray code
~~~~~~~~~~~~~~~~~~~~

Receive decisions are level indices 0 to 3, from the lowest level up. The
transmit ports carry gray codes, which the serializer maps to levels.

=====  =========  =================
level  gray code  nominal amplitude
=====  =========  =================
0      00         -3
1      01         -1
2      11         +1
3      10         +3
=====  =========  =================

PAM2 symbols use levels 0 and 3 only: bit 0 is sent as level 0 and bit 1 as
level 3. On receive a PAM2 bit is the decision MSB (1 for levels 2 and 3).

Frame layout
~~~~~~~~~~~~

A frame is 1,344 symbols, exactly 12 words of 112, so a frame that starts at
lane ``o`` of one word starts at lane ``o`` of every twelfth word after it.
The framer always starts a frame at lane 0 of its word 0. Symbol ``s`` of the
frame is lane ``s mod 112`` of frame word ``s div 112``.

===============  ===========================================  ==========
symbols          content                                      modulation
===============  ===========================================  ==========
0 to 31          marker ``0xECC78A4A``, bit 31 first          PAM2
32 to 1,295      PRBS31 training pattern                      PAM4
1,296 to 1,311   request field, bit 15 first                  PAM2
1,312 to 1,327   status field, bit 15 first                   PAM2
1,328 to 1,343   CRC-16 over request then status, bit 15      PAM2
                 first
===============  ===========================================  ==========

The marker has a largest off-peak aperiodic autocorrelation of 4 out of 32.

PRBS31
~~~~~~

The generator produces the bit sequence ``b`` with ``b[n] = 1`` for ``n`` from
0 to 30 and ``b[n] = b[n-31] XOR b[n-28]`` after that (polynomial
x^31 + x^28 + 1, no output inversion). Transmit word ``j``, counted from the
first word the framer sends after it is enabled, takes bits ``224j`` to
``224j + 223``, and lane ``l`` takes ``b[224j + 2l]`` as the gray-code MSB and
``b[224j + 2l + 1]`` as the LSB. Marker and trailer symbols replace the
generator's symbols in their positions, so the generator advances 224 bits in
every word whatever the word holds. The generator restarts from its seed
whenever the framer restarts at word 0 after being stopped.

CRC-16
~~~~~~

The CRC uses polynomial 0x1021 (x^16 + x^12 + x^5 + 1), a seed of 0xFFFF,
bits taken MSB first (request bit 15 first, status bit 0 last), no reflection
and no final inversion. For request 0x0000 and status 0x0000 the CRC is
0x84C0. A receiver recomputes the CRC over the received request and status
fields and compares it with the received CRC.

Request field
~~~~~~~~~~~~~

=======  ========  =====================================================
bits     name      meaning
=======  ========  =====================================================
[1:0]    REQ_CM2   c(-2) request: 00 hold, 01 increment, 10 decrement
[3:2]    REQ_CM1   c(-1) request, same codes
[5:4]    REQ_C0    c(0) request, same codes
[7:6]    REQ_CP1   c(+1) request, same codes
[8]      PRESET    preset request
[10:9]   PIDX      preset index 0 to 3
[15:11]  --        reserved, sent as 0, ignored on receive
=======  ========  =====================================================

Code 11 is never sent and is received as hold.

Status field
~~~~~~~~~~~~

=======  ========  =====================================================
bits     name      meaning
=======  ========  =====================================================
[1:0]    STS_CM2   c(-2) status: 00 not updated, 01 updated, 10 minimum,
                   11 maximum
[3:2]    STS_CM1   c(-1) status, same codes
[5:4]    STS_C0    c(0) status, same codes
[7:6]    STS_CP1   c(+1) status, same codes
[8]      READY     receiver ready: the sender has finished training its
                   partner and waits for mission mode
[15:9]   --        reserved, sent as 0, ignored on receive
=======  ========  =====================================================

Transmit mux
~~~~~~~~~~~~

The transmit mux selects the framer while the captured mode is training and
the PCS symbols otherwise. It switches only at a frame boundary. Entering PCS,
the framer finishes the frame in flight, the mux selects the PCS at the word
that would have been word 0, and only then do the framer and PRBS clock-gate
enables fall. Returning to training, the enables rise, the word counter
restarts at word 0 with the PRBS at its seed, and the mux selects the framer
at that word. A training frame is therefore never cut short, and the
serializer sees whole frames between PCS words. A PCS word reaches
``ser_tx_sym`` one cycle after it is on ``pcs_tx_sym``. ``tx_mission`` reports the
mux, not the supervisor, so it is also 1 while the captured mode is idle, after
a reset and before the first bundle arrives (``rx_mission`` gives the
supervisor's mission state). ``tx_mission`` is 1 exactly in the cycles in
which ``ser_tx_sym`` carries a PCS word. While the transmit domain is in reset
the serializer port drives level 0 (gray 00) on every lane.

Deframer
--------

The deframer takes the decision MSB of every lane, keeps the previous word,
and compares the marker at all 112 start offsets of the two-word window, so a
marker that straddles a word boundary is found. When several offsets match in
one word the lowest offset is taken.

It has three states. In search it looks at every offset every cycle. The first
match makes it a candidate at that offset, and from then on it checks only the
expected offset, once every 12 words. A frame is good when its marker is at
the expected offset and its CRC matches. In candidate, a frame without its
marker returns the deframer to search, a frame with a bad CRC clears the good
count, and LOCK_GOOD consecutive good frames declare lock. The frame whose
marker made the deframer a candidate is the first of them, and the frame that
completes them is not passed on. In lock, LOSS_BAD consecutive frames each
missing its marker or failing its CRC declare loss and return it to search.
LOCK_GOOD and LOSS_BAD come from LOCK_CFG; a value of 0 acts as 1.

A frame without its marker is judged at its end like any other. When the
deframer returns to search, the search resumes at lane 0 of the word in which
the next frame would start, so a marker at the same offset is found at once.

The request and status fields of a frame are passed on, with a frame-good
pulse, only for a good frame received in lock (including the frames counted
towards loss). A frame with a bad CRC or a missing marker is dropped whole and
nothing downstream sees its fields. Every frame result in candidate or lock,
good or bad, also gives a frame-end pulse, which times the bundle launch. The
deframer counts CRC errors (frames in lock whose marker was present but whose
CRC failed) and lock losses.

In mission the deframer's clock is stopped. From the second cycle of mission
STATUS lock reads 0 and no CRC error or lock loss is counted, and when mission
ends the deframer starts again in search.

Responder
---------

The responder keeps the local coefficients, their validity, the per-tap
statuses and the request field of the last good frame. It acts only on
frame-good pulses.

Edges
~~~~~

For each tap, an edge is a good frame whose request for the tap is increment
or decrement where the last good frame had hold. Bad frames between the two do
not matter. A level that repeats is never applied again, and a direct change
between increment and decrement is not an edge and leaves the status as it
is. The last-good-request register changes only on good frames. It keeps its
value through bad frames, lock loss, re-lock and supervisor restarts. After a
receive-domain reset it is unknown: the first good frame is stored and takes
no edge of any kind.

Presets
~~~~~~~

An edge of the preset bit (1 where the last good frame had 0) loads the local
preset selected by PIDX into all four coefficients, sets the coefficients
valid, and sets all four tap statuses to updated. They stay updated while the
preset bit stays 1. In the first good frame with the preset bit 0, a tap edge
is served as a step and reports its own status, and the other taps return to
not updated. A frame with the preset bit 1 ignores its tap requests (they are
still stored as the last good request). A preset is loaded as programmed,
without a limit check, so software must program presets inside the limits.

Steps
~~~~~

After a receive-domain reset the coefficients are not valid, read as 0, and
tap steps are refused with the status left not updated, until a preset has
been served. With valid coefficients, an increment edge on tap ``t`` is
refused with status maximum when ``c[t]`` is at or above its maximum, or when
the step would raise ``|c[t]|`` and the running sum of magnitudes is at or
above SUM_MAX. A decrement edge is refused with status minimum under the
mirror conditions (at or below its minimum, or raising ``|c[t]|`` with the
sum at SUM_MAX). Otherwise the step of one code is applied and the status is
updated, even when the new value lands on a limit. A refused step leaves the
coefficient unchanged. Several tap edges in one frame are taken in tap order
c(-2), c(-1), c(0), c(+1), each against the running sum left by the ones
before it. A tap's status returns to not updated in the first good frame in
which its request is hold.

Reply
~~~~~

The responder's statuses and coefficients are registered at most two cycles
after the frame-good pulse. The status field sent to the partner is the four
tap statuses with READY from the supervisor. Supervisor restarts do not reset
the responder, which keeps serving the partner.

Fallback to the recovery preset
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

When both parts hold a setting that breaks the other's frame lock, neither
blind pass can reach its partner, because each rides on frames that the
other side cannot lock to. The responder breaks this deadlock with its own
recovery preset.

While the supervisor is in training or failed, the responder counts frame
slots (the 12-cycle slots of the timers) since the last frame-good pulse. The
count runs on through restarts and is cleared by every frame-good pulse. In
idle, local done, wait and mission it is held at 0. On the slot tick at which
the count reaches or passes FALLBACK_SLOTS the responder loads RECOVERY_PRESET
into all four coefficients, sets them valid, and sets all four tap statuses to
not updated. The fallback's coefficients go out with the next bundle launch.
Only one fallback is made until a frame-good pulse or a state other than
training and failed clears the count. A FALLBACK_SLOTS of 0 turns the fallback
off. Every fallback advances CNT_FALLBACK. A frame-good pulse in the slot in
which the count would reach FALLBACK_SLOTS clears it, and no fallback is made.

The fallback does not report updated. A status of updated would answer a
request of the partner's that was never served, and the partner would take
the recovery preset for the setting it asked for. The last-good-request
register is not changed by a fallback, so a request that the partner still
sends is judged on its edge, against the last good frame before the silence,
once frames flow. A preset edge is served as usual. A tap edge is refused
with its status left not updated, as with coefficients not valid, from the
fallback until a preset has been served, because the partner would otherwise
take a step from the recovery preset for a step from the setting it knows.
The partner's command then times out and its restart sets a preset first. A
fallback is allowed while the coefficients are not valid. RECOVERY_PRESET is
loaded as programmed, without a limit check, so software must program it
inside the limits, as for the presets.

The coefficients, statuses and CNT_FALLBACK change in the second cycle
after the slot tick of the fallback.

A part that cannot lock restarts once every restart period, the shorter of
LOCK_TIMEOUT and 2 x BLIND_SLOTS + HOLD_MIN + (REQ_RETRIES + 1) x
REQ_TIMEOUT slots (152 slots with the default timers), and its supervisor
enters failed at restart MAX_RESTARTS + 1. FALLBACK_SLOTS must exceed four
restart periods, so that a part whose own receiver alone is broken recovers
by its blind passes over the presets first. It must also exceed the
partner's longest wait, (REQ_RETRIES + 1) x REQ_TIMEOUT slots plus the round
trip. A shorter count can fall back while the partner's hold still waits for
not updated after a served request, and the partner then reports the request
done on the recovery preset. It should stay below MAX_RESTARTS + 1 restart
periods, so that the fallback comes in training. The default of 1,024 slots
lies between 4 and 9 periods of the default timers. With other timers the
supervisor can reach failed first. The count then runs on in failed, and
after the fallback a START trains normally. Loading RECOVERY_PRESET changes
the signal that the partner receives, so its reset value is one that opens
the PAM2 marker and trailer on every channel of the channel model.

Request engine
--------------

The request engine sends our requests and holds at most one outstanding. Its
request field goes out in every frame until it changes.

======  ===============================================================
state   behaviour
======  ===============================================================
idle    sends hold, accepts a software command (which runs init first)
blind   recovery after a restart caused by lock: sends hold for
        BLIND_SLOTS slots, then a preset request with the recovery index
        for BLIND_SLOTS slots, without reading status, then goes to init
init    sends hold, ignores all status for HOLD_MIN slots, then waits for
        a good frame with all four tap statuses not updated
ready   sends hold and accepts one command
send    sends the request level, waits for a good frame whose status for
        the tap (all four taps for a preset) is not not-updated
hold    sends hold, waits for a good frame whose status for the tap (all
        four for a preset) is not updated, then reports the result
======  ===============================================================

Every training start and restart enters init (through blind when the restart
cause was lock not acquired or lock lost). The recovery index is 0 after a
receive-domain reset. A blind pass requests the first preset at or after the
recovery index that is not marked in the hill climber's lock-breaking mask
(the index itself when all four are). The index moves to that preset when the
request starts and to the preset after it when the pass ends, so repeated lock
failures step through the partner's presets.

HOLD_MIN must cover the round trip from our first hold frame to a partner
frame that answers it. That is about 77 + 2L cycles, where L is the one-way
latency of the serializer, channel and front end, so the default of 8 slots
covers L up to 9 cycles. BLIND_SLOTS must be at least HOLD_MIN, and
LOCK_TIMEOUT must exceed twice BLIND_SLOTS plus LOCK_GOOD frames.

The result of a tap request is the status seen in send: updated, minimum or
maximum. The result of a preset request is updated. It is reported when hold
completes. Every wait (init, send, hold) has a timer of REQ_TIMEOUT slots and
starts with its own REQ_RETRIES retries. When the timer expires the timeout
counter advances, and while fewer than REQ_RETRIES retries have been made the
timer re-arms and the same level keeps going out: a retry never makes a new
hold-to-request edge, because a partner whose reply was lost may already have
applied the request. When the timer expires with the retries spent, the result
is failed and the supervisor is told.

Commands come from the hill climber while the supervisor trains and from the
software request path while it is idle. A command is accepted only in ready
(or in idle from software). A training start while a software command is in
flight aborts it with result failed.

Supervisor
----------

=============  ==============================================================
state          behaviour
=============  ==============================================================
idle           training frames are sent, nothing is tuned; START starts
               training whatever the CDR lock, and AUTO starts it once CDR
               lock is seen
training       the hill climber tunes the partner (with CLIMB_EN 0, training
               ends as soon as the request engine has finished init)
local done     READY is sent; waits for a good frame with the partner's READY
wait           counts WAIT_SLOTS frame slots, then enters mission
mission        mode mission: the PCS is sent, the datapaths are gated
failed         training frames are sent, nothing is tuned, until START
=============  ==============================================================

Restart causes and where they act:

==========================================  ========  ==========  ====  =======
cause                                       training  local done  wait  mission
==========================================  ========  ==========  ====  =======
request engine failed                       yes       --          --    --
lock not acquired within LOCK_TIMEOUT       yes       no          no    --
lock lost                                   yes       no          no    --
training timer (TRAIN_TIMEOUT)              yes       no          no    --
local-done timer with partner READY unseen  --        yes         --    --
good frame with partner READY 0             --        --          yes   --
PCS link fault held FAULT_SLOTS (FAULT_EN)  --        --          --    yes
software RESTART                            yes       yes         yes   yes
transmit-domain reset                       yes       yes         yes   no
==========================================  ========  ==========  ====  =======

A restart returns to training, counts one restart and records its cause. When
the count exceeds MAX_RESTARTS the supervisor enters failed instead. START
from idle or failed clears the count. STOP returns to idle from any state.
When several causes meet in one cycle one restart is counted and the cause
recorded is the highest in the table order above, software taking precedence
over all. A request-engine failure while the deframer has not been locked
since the last training start or restart is recorded as lock not acquired, so
the restart runs a blind pass. The lock timer starts at every training start
and restart and stops at lock.

The training timer must exceed the whole climb, about the window budget times
44 dwells of ``settle + 2^(n - 1 + scale) + 8`` cycles, plus the handshakes. Its
default of 64 units (about 12.6 M cycles) covers n up to 12 at scale 0, and
software programs it longer for larger n. The local-done timer counts slots
since the last good frame, so it restarts training only when the partner has
stopped framing, not when the partner is still training. The wait is longer than the worst skew between the two sides'
handovers, so WAIT_SLOTS must be at least 4.

All timers count frame slots, which are 12 receive cycles from a free-running
counter. A timer of N slots expires on the Nth slot tick after it was cleared,
and a value of 0 acts as 1. READY stays 1 from local done through mission, so
a frame in flight at the handover never tells a waiting partner to retrain.

STATUS reports the state and the last restart cause with these codes:

====  ==========  ==========================================
code  state       last restart cause
====  ==========  ==========================================
0     idle        none
1     training    request engine failed
2     local done  lock not acquired
3     wait        lock lost
4     mission     training or local-done timer
5     failed      software RESTART
6     --          transmit-domain reset
7     --          partner READY 0 in wait, or PCS link fault
====  ==========  ==========================================

Crossing between the domains
----------------------------

One bundle crosses from receive to transmit: the request field, the status
field, the four coefficients with a load flag, and the mode (0 idle, 1
training, 2 mission). The supervisor sends mission in mission and training in
every other state. Idle is only the cleared value on the transmit side.

The receive side launches a bundle by loading its registers and toggling one
toggle flop. It launches three cycles after every frame-end pulse, and, while
the deframer is neither candidate nor locked, every 12 cycles from a
free-running slot. Two launches are never closer than 12 cycles. The load flag
is 0 while the responder's coefficients are not valid. While they are valid it
is 1 when they changed since the last launch, and on the first launch after a
transmit-domain reset. The
bundle data registers are not reset, so a receive reset never disturbs data
that the transmit side may be sampling.

The transmit side synchronizes the toggle through two flops and captures the
bundle on a change. The driver registers load from a captured bundle with the
load flag set three cycles after capture, with ``drv_load`` in the first cycle
of the new values. A load of the values the driver already holds gives no
strobe. The receive reset is carried into the transmit domain as a
level through a two-flop synchronizer. While that level is asserted the
captured bundle is held cleared (mode idle, load flag 0) and any pending
driver load is cancelled, so the driver keeps either the old or the new
coefficients whole. Training frames then stop at the next frame boundary.

A transmit-ready flag (0 in transmit reset, 1 after) and ``tx_mission`` cross
back through bit synchronizers. After either domain leaves reset the receive
side launches the whole bundle again at its next slot.

Every path from one domain into the other (bundle, toggle, receive-reset
level and the two bit synchronizers) has at most one receive period (2,108 ps)
of delay, clock latency not counted. The bundle has then settled before the
capture, which comes at least two transmit cycles after the toggle is first
sampled, and it holds until the next launch 12 cycles later.

Reset of one domain
-------------------

==================  ==========================================================
event               outcome
==================  ==========================================================
receive reset       deframer to search, supervisor to idle, request engine to
                    idle, responder coefficients invalid (read 0) and its last
                    request unknown, registers to their reset values, PREADY
                    low, the captured bundle cleared on the transmit side; the
                    driver keeps its values; the serializer finishes the frame
                    in flight and then sends PCS symbols until a bundle with
                    mode training arrives
transmit reset      framer, PRBS, mux and captured bundle reset; the
                    serializer drives level 0; the driver registers take the
                    preset 0 reset values without a ``drv_load`` strobe; the
                    receive side sees transmit-ready fall, restarts training
                    if it is in training, local done or wait, and resends the
                    bundle (with the load flag when its coefficients are
                    valid) when transmit-ready returns
==================  ==========================================================

Reply latency
-------------

The status for a request is in the trailer of the first or second frame that
starts at the serializer port after the word holding the request's last
trailer symbol is sampled at ``afe_dec``. The table counts receive cycles from
that sampling edge (cycle 0). Transmit cycles are counted in the same units,
with one extra cycle for the unknown phase between the clocks. Over the 24
cycles involved, 200 ppm moves the phase by 0.005 cycles.

=====  ========================================================  ==========
cycle  event                                                     limit
=====  ========================================================  ==========
0      last trailer word sampled into the deframer input
<= 6   frame-good and frame-end pulse with the fields            6
<= 8   responder status and coefficients registered              8
<= 9   bundle launched (frame end + 3), toggle changes           9
<= 13  toggle through the two-flop synchronizer and edge detect  13
       (3 transmit cycles + 1 for phase)
<= 14  bundle in the capture register                            14
>= 20  the second frame's fields sampled by the framer (see
       below)
=====  ========================================================  ==========

The first frame that starts at the serializer port after cycle 0 may start a
fraction of a cycle after it, so the second starts no earlier than cycle 12 at
the port. The framer has one output register, so that frame's word 0 is in
the framer from cycle 11 and its word 8 ends at cycle 20, when the fields are
sampled. The slack is 20 - 14 = 6 cycles, against the 3 required.

Registers
---------

All registers are 32 bits at word-aligned byte offsets. PREADY is 1 in every
cycle outside receive reset, so every access completes in its access phase.
PSLVERR is 1 for an access to an unmapped offset (a read returns 0 and a write
does nothing), for a write to a read-only register (which does nothing), and
for a refused command as given below. A write takes effect in the cycle after
its access phase, and hardware that reads a register in that same cycle sees
the old value. Registers of a feature left out of the build read 0 and ignore
writes without an error. Unlisted bits read 0.

======  ===============  ====  =================================================
offset  name             type  fields
======  ===============  ====  =================================================
0x000   ID               RO    0x424C5410: [31:8] "BLT", [7:4] major version (1),
                               [3:0] minor version (0)
0x004   BUILD            RO    [0] BG_MONITOR, [1] CM2_SEARCH, [15:8] lanes
                               (112), [19:16] coefficient width (7), [23:20]
                               frame words (12)
0x008   CTRL             RW    [0] START, [1] RESTART, [2] STOP (write 1,
                               read 0); [3] AUTO (0); [4] CLIMB_EN (1);
                               [5] FAULT_EN (0); [6] BG_EN (0)
0x00C   STATUS           RO    [2:0] supervisor state, [6:4] last restart
                               cause, [8] lock, [9] partner READY seen,
                               [10] transmit ready, [11] transmit mission,
                               [12] request engine busy, [13] eye monitor busy,
                               [14] hill climber busy, [15] coefficients valid,
                               [23:16] restart count
0x010   IRQ_STATUS       W1C   [0] mission entered, [1] failed, [2] restart,
                               [3] lock lost, [4] software request done,
                               [5] eye window done, [6] low eye, [7] hill
                               climber done
0x014   IRQ_ENABLE       RW    same bits (0)
0x018   RESTART_CFG      RW    [3:0] MAX_RESTARTS (8)
0x020   TRAIN_TIMER      RW    [15:0] TRAIN_TIMEOUT in units of 16,384 slots (64)
0x024   LOCK_TIMER       RW    [15:0] LOCK_TIMEOUT slots (256)
0x028   REQ_TIMER        RW    [15:0] REQ_TIMEOUT slots (32), [19:16]
                               REQ_RETRIES (3)
0x02C   HOLD_CFG         RW    [7:0] HOLD_MIN slots (8), [15:8] BLIND_SLOTS (8),
                               [23:16] WAIT_SLOTS (16)
0x030   DONE_TIMER       RW    [15:0] DONE_TIMEOUT slots without a good frame
                               (4096)
0x034   FAULT_TIMER      RW    [15:0] FAULT_SLOTS (16)
0x038   LOCK_CFG         RW    [3:0] LOCK_GOOD (3), [7:4] LOSS_BAD (4)
0x03C   FALLBACK_CFG     RW    [15:0] FALLBACK_SLOTS (1024)
0x040   TAP_LIMIT0..3    RW    one word per tap at 0x040 + 4t: [6:0] minimum,
                               [14:8] maximum (defaults below)
0x050   SUM_LIMIT        RW    [8:0] SUM_MAX (48)
0x054   RECOVERY_PRESET  RW    PRESET packing (0x7C1E7402: 2, -12, 30, -4)
0x060   PRESET0..3       RW    one word per preset at 0x060 + 4p: [6:0] c(-2),
                               [14:8] c(-1), [22:16] c(0), [30:24] c(+1)
0x070   LOCAL_COEF       RO    responder coefficients, PRESET packing
0x074   LOCAL_STS        RO    [7:0] responder tap statuses (status field
                               packing), [8] coefficients valid
0x078   RX_FIELDS        RO    [15:0] last good request received, [31:16]
                               last good status received
0x07C   TX_FIELDS        RO    [15:0] request field sent, [31:16] status
                               field sent
0x080   SW_REQ           RW    [1:0] tap, [3:2] command (1 increment,
                               2 decrement, 3 preset), [5:4] preset index,
                               [31] GO (write 1, read 0)
0x084   SW_RESULT        RO    [2:0] result (0 none, 1 updated, 2 minimum,
                               3 maximum, 4 failed), [8] busy
0x090   EYE_CFG          RW    [4:0] target exponent n (10), [9:8] dwell
                               scale (0), [23:16] settle cycles (16)
0x094   EYE_MASK         RW    [13:0] lane-group mask, group g is lanes 8g to
                               8g + 7 (all ones)
0x098   EYE_CMD          RW    [0] START (write 1, read 0)
0x09C   EYE_HEIGHT       RO    [7:0] eye 0, [15:8] eye 1, [23:16] eye 2,
                               [31:24] minimum
0x0A0   EYE_CLOSED       RO    [23:0] closed-eye figure, [25:24] worst eye
0x0A4   EYE_EDGE0..2     RO    one word per eye at 0x0A4 + 4k: [7:0] upper
                               edge, [15:8] lower edge, two's complement
0x0B0   HCL_CFG          RW    [7:0] window budget (80), [17:8] handshake
                               budget (250)
0x0B4   HCL_RESULT       RO    [1:0] best preset, [3:2] reason (0 running,
                               1 converged, 2 window budget, 3 handshake
                               budget), [15:8] final minimum height,
                               [19:16] lock-breaking preset mask
0x0B8   HCL_OFFSET       RO    final offsets from the best preset, two's
                               complement: [7:0] c(-2), [15:8] c(-1),
                               [23:16] c(+1)
0x0BC   HCL_COUNT        RO    [7:0] windows used, [23:8] handshakes used
0x0C0   BG_CFG           RW    [6:0] low-eye threshold (8), [31:16] slots
                               between background windows (1024)
0x0C4   BG_HEIGHT        RO    EYE_HEIGHT packing, last background window (a
                               background window also loads EYE_HEIGHT,
                               EYE_CLOSED and EYE_EDGE0..2, counts in
                               CNT_WINDOW and sets IRQ bit 5)
0x0D0   CNT_HSHAKE       RC    completed handshakes
0x0D4   CNT_WINDOW       RC    measurement windows
0x0D8   CNT_CRC          RC    CRC errors in lock
0x0DC   CNT_LOSS         RC    lock losses
0x0E0   CNT_TIMEOUT      RC    request engine timer expiries
0x0E4   CNT_RETRY        RC    request engine retries
0x0E8   CNT_RESTART      RC    supervisor restarts
0x0EC   CNT_FALLBACK     RC    responder fallbacks to RECOVERY_PRESET
======  ===============  ====  =================================================

Reset values are in parentheses. The counters, SW_RESULT, RX_FIELDS and
TX_FIELDS reset to 0. The counters (type RC) are 16 bits, saturate at 0xFFFF,
and are cleared by a write of any value.

================  =======  =======
tap limit         minimum  maximum
================  =======  =======
c(-2)             -8       8
c(-1)             -20      8
c(0)              16       48
c(+1)             -20      8
================  =======  =======

==========  =====  =====  ====  =====
preset      c(-2)  c(-1)  c(0)  c(+1)
==========  =====  =====  ====  =====
0           0      0      40    0
1           0      -6     40    0
2           0      -10    34    -2
3           2      -12    30    -4
==========  =====  =====  ====  =====

Software request path
~~~~~~~~~~~~~~~~~~~~~

A write to SW_REQ with GO set issues one tap step or preset request through
the request engine. It is accepted only while the supervisor is idle, no
software request is in flight and the command is not 0. Otherwise it is
refused with PSLVERR and nothing changes. An accepted request sets busy and
runs init first unless the engine has finished init since the last receive
reset, training start or restart, and no command has failed or been stopped in
flight since. It ends with the result in SW_RESULT, busy cleared and IRQ bit 4
set.

Where accesses meet
~~~~~~~~~~~~~~~~~~~

==========================================  ==================================
meeting                                     outcome
==========================================  ==================================
hardware sets an IRQ_STATUS bit in the      the bit is 1 (the set wins)
cycle software clears it
a counter increments in the cycle software  the counter reads 1 afterwards
clears it
CTRL written with several of START,         STOP wins over RESTART, RESTART
RESTART, STOP                               over START
software RESTART with a hardware cause in   one restart, cause software
the same cycle
START while a software request is in        the request ends failed, training
flight                                      starts
GO while busy or not idle                   PSLVERR, no change
EYE_CMD START while not idle or the eye     PSLVERR, no change
monitor is busy
EYE_CMD START whose access phase is the     accepted: the window runs to its
last idle cycle, in which AUTO starts       end with its done pulse, and the
training                                    climber's first window follows it
limit, preset or timer written while in     the new value is used from the
use                                         cycle after the write
good frame with the preset bit and tap      the preset is served, the tap
requests                                    requests are stored, not applied
several tap edges in one good frame         tap order against the running sum
responder and request engine changes in     one launch carries both
one frame slot
driver load pending at a transmit reset     the reset wins, no load
frame-good pulse in the first cycle of      free: the frame is taken or
mission                                     dropped
a wait's answer in the cycle its timer      the answer wins, and no expiry or
expires                                     retry is counted
==========================================  ==================================

Eye monitor
-----------

A window measures all three eyes at the present partner setting. Eye ``k``
lies between levels ``k`` and ``k + 1``. The threshold code ``d`` on
``afe_dac_code`` is a signed 7-bit value from -64 to 63.

Each edge is found by a seven-step binary search, one dwell per step. A dwell
drives the code, skips the settle cycles, and then counts for exactly
``2^(n - 1 + scale)`` cycles, with no early end. For the upper edge of eye
``k`` the class is the symbols decided ``k + 1`` and a hit is such a symbol
with its error bit 0. For the lower edge the class is the symbols decided
``k`` and a hit is such a symbol with its error bit 1. Only lanes of groups
set in EYE_MASK count. The ratio is above the target when
``hits * 2^n > count``.

The upper edge ``u`` starts at -64. For ``b`` from 6 down to 0 the dwell is at
``u + 2^b``, and when the ratio there is not above the target ``u`` takes that
value. The lower edge ``l`` starts at 63. For ``b`` from 6 down to 0 the dwell
is at ``l - 2^b``, and when the ratio is not above the target ``l`` takes that
value. The window runs eye 0 upper, eye 0 lower, eye 1 upper, eye 1 lower, eye
2 upper, eye 2 lower. The height of eye ``k`` is ``u - l`` clamped at 0, the
minimum is the least of the three, and the worst eye is the lowest index with
the minimum height.

When the minimum is 0 the window adds two dwells on the worst eye ``w``. The
first is at ``u_w + 4`` and counts the upper-edge class, the second is at
``l_w - 4`` and counts the lower-edge class, each code clamped to -64 to 63.
The closed-eye figure is the sum of their hits, saturated at 2^24 - 1, and is
0 when the minimum height is above 0. A closed eye has its edges at the data
threshold, because the classes are taken by decision, so the figure counts the
symbols of the two levels that lie within about four codes of the threshold.
It falls as a closed eye opens, so it ranks settings where every height reads
0.

Ownership follows the supervisor: the hill climber in training, the
background monitor in mission, software in idle. A software window in flight
when training starts runs to its end, and the climber's first window follows
it.

Dwell timing is fixed so that the reference model can replay the same symbol
record. Let cycle ``T`` carry the start command, ``D = 2^(n - 1 + scale)``,
``P = settle + D + 8`` and ``S_i = T + 1 + i * P``. For a window started by
EYE_CMD, ``T`` is the cycle after the access phase. Dwell ``i`` drives its code
on ``afe_dac_code`` in cycles ``S_i`` to ``S_(i+1) - 1`` and counts the words
on ``afe_dec`` and ``afe_err`` in cycles ``S_i + settle + 1`` to
``S_i + settle + D``. Those are the symbols that the front end sampled, one
register stage earlier, in cycles ``S_i + settle`` to ``S_i + settle + D - 1``,
each sliced against the dwell's code. After the last dwell ``j`` the results
are valid with the done pulse in cycle ``S_(j+1) + 1``, and the busy flag is
high from ``T + 1`` to ``S_(j+1)``. The configuration (n, scale, settle, mask,
mode) is latched at the start command, an exponent outside 10 to 20 is clamped
into that range, a start command while busy is ignored, and the code stays at
its last value between windows.

Leaving mission aborts a background window in flight. The monitor stops in
the next cycle without a done pulse, its results keep their values, and the
hill climber's first window can start at once.

In background mode the same rules hold in units of slot strobes instead of
cycles. The strobe comes one cycle in 16, in cycles ``T + 16k`` for ``k`` from
1, and the whole eye datapath advances only on a strobe. A dwell counts the
words in the strobe cycles, and the code of dwell ``i`` changes in the cycle
after strobe ``S_i - 1``, the code of dwell 0 in cycle ``T + 1`` as in the
foreground. The end of a background window is the exception: the done pulse
comes two cycles after strobe ``S_(j+1) - 1``, with the results final, and
busy is low from that cycle.

Hill climber
------------

The climber first measures the partner's four presets in order: a preset
handshake and a window each. The best preset has the best metric, the lower
index winning a tie, and the partner is returned to it (unless it is the last
preset measured, where the partner already is). Its metric becomes the
recorded metric and all offsets are 0.

It then runs coordinate descent over c(-1), c(+1) and, when built, c(-2), in
that order. The step ``s`` starts at 2. A move of step ``s`` on tap ``t`` in
direction ``d`` is up to ``s`` handshakes, counting only updated replies as
steps taken; a minimum or maximum ends the move at the partner's limit. A
window is measured only if a step was taken. The first direction tried on a
tap is its last accepted direction (initially decrement for c(-1) and c(+1),
increment for c(-2)). When the window's metric is better than the recorded
one the move is accepted: the recorded metric and the offset change, and the
climber goes on to the next tap. Otherwise the steps taken are reverted and
the other direction is tried the same way. After a pass over all taps with no
accepted move the step halves, and a pass at step 1 with no accepted move is
convergence.

Metric A is better than metric B when A's minimum height is greater, or when
both minimum heights are 0 and A's closed-eye figure is lower. The recorded
metric is replaced only by an accepted move. Before each move the climber
stops if the windows used have reached the window budget or the handshakes
used have reached the handshake budget, and reports the reason. When both
budgets are reached, the reason is the window budget. Preset handshakes, steps
and reverts all count as handshakes. A preset whose handshake or window lost
lock in an earlier attempt of the same training is marked in a lock-breaking
mask and skipped. A handshake counts from the cycle in which the request
engine takes its command, so a lock loss while the command is only offered
(the engine in init or blind) marks nothing. The mask survives restarts. It is
cleared by a receive reset, by STOP, on entering failed, and by a start that
finds all four presets marked.

A lock loss during coordinate descent marks a partner setting in the same
way. A setting is the best preset index with the three offsets. A move of
step ``s`` on tap ``t`` in direction ``d`` from the offsets ``o`` requests the
settings ``o + k*d`` on tap ``t`` for ``k`` from 1 to ``s`` in turn, and its
revert requests them back. A step counts as requested from the cycle in
which the request engine takes its command. A step answered minimum or maximum
leaves the partner where it was, so from that answer on it no longer counts.
The move is in flight from the take of its first step until it is accepted,
its last revert is answered, or its first step is answered minimum or
maximum. A loss between moves marks nothing. A lock loss while a move is in flight (its steps, its window or its
revert) marks the farthest setting that the move has requested, whether or
not that handshake completed, because every setting before it held lock. A
further lock loss in the same move marks a setting only if the farthest
setting has changed since the move's last mark. The climber keeps up to four
marked settings, and a fifth replaces the oldest. Before a move is made, and
after its budget check, its settings are compared with the marked ones. A
move that would request a marked setting is not made. It takes no handshake
and no window and counts as a rejected move: the climber tries the other
direction, or goes on to the next tap, and a pass in which every move was
rejected or not accepted counts towards convergence as before. The marked
settings survive restarts and are cleared together with the preset mask.
