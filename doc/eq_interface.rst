Bataan-EQ interface specification
=================================

Bataan-EQ is the receive equalizer and detector of one 106 Gb/s PAM4 lane.
It takes 112 ADC samples a cycle, equalizes them with an FFE to the
partial-response target ``L·(a(k) + h1·a(k-1))``, slices them with a one-tap
speculative DFE, and detects them again with a sliding-block PAM4 MLSD. The
DFE decisions, error-slicer bits and error signs leave on the DFE port. The
data port carries the MLSD or the DFE decisions, as the mode register selects.

Everything runs on ``rx_clk`` (474.3 MHz, 112 symbols a cycle). A word is the
112 samples of one cycle, lane 0 first in time. Symbol ``k = 112w + l`` is
lane ``l`` of word ``w``. Builds with fewer lanes (``LANES``) number their
symbols the same way with ``LANES`` in place of 112.

Ports
-----

===================  ===  ===========  =============================================
port                 dir  width        description
===================  ===  ===========  =============================================
``rx_clk``           in   1            clock
``rx_rst_n``         in   1            reset, active low, asynchronous
``test_en``          in   1            holds every clock gate open (scan test)
``adc_data``         in   7·LANES      samples, lane ``l`` at ``[7l+6:7l]``, two's
                                       complement
``adc_valid``        in   1            the word on ``adc_data`` is valid
``dac_code``         in   7            error-slicer threshold code, two's complement
``dfe_dec``          out  2·LANES      DFE decisions, level index of lane ``l`` at
                                       ``[2l+1:2l]``
``dfe_err``          out  LANES        error-slicer bits
``dfe_esign``        out  LANES        error signs
``dfe_valid``        out  1            the DFE port carries a valid word
``pcs_dec``          out  2·LANES      data port decisions, same packing as
                                       ``dfe_dec``
``pcs_valid``        out  1            the data port carries a valid word
``adapt_freeze``     in   1            adaptation freeze level, sampled with the
                                       word (see Adaptation)
``psel``             in   1            APB3
``penable``          in   1            APB3
``pwrite``           in   1            APB3
``paddr``            in   12           APB3 byte address
``pwdata``           in   32           APB3
``prdata``           out  32           APB3
``pready``           out  1            APB3, low while the block is in reset
``pslverr``          out  1            APB3
``irq``              out  1            interrupt, level, registered (see
                                       Interrupts)
===================  ===  ===========  =============================================

Every output is registered. Level index ``i`` stands for the amplitude
``a = 2i - 3``, so indices 0 to 3 are -3, -1, +1 and +3. The format of
``dfe_dec``, ``dfe_err`` and ``dac_code`` is that of Bataan-LT's ``afe_dec``,
``afe_err`` and ``afe_dac_code``.

Word timing
-----------

We count rising edges of ``rx_clk``. Word ``n`` is the word that the block
samples from ``adc_data`` at edge ``n`` together with ``adc_valid``. Its
results are registered at fixed edges after it:

=====================================  ==================  =======
result of word ``n``                   registered at edge  latency
=====================================  ==================  =======
DFE port                               ``n + 9``           9
data port, DFE mode                    ``n + 10``          10
data port, MLSD mode                   ``n + 42``          42
adaptation update                      ``n + 11``          11
=====================================  ==================  =======

The valid outputs carry ``adc_valid`` of the word through the same delay,
except during a mode switch (see Modes). The block takes a word every cycle
and never stalls.

A word sampled with ``adc_valid`` low is an invalid word. It enters the
datapath as 112 zero samples, so the FFE of the neighbouring valid words sees
zeros in its place. The contents of a port while its valid is low are not
specified.

Port timing
-----------

Every port is timed against ``rx_clk``. The reset and ``test_en`` carry the
input delays too, although their paths are cut (the reset is asynchronous,
the test enable is static). Times are in ps after the rising edge of the
clock at the block's clock pin.

The flops on the far side of every port are clocked from the same source as
the block, through a clock tree of the same kind as the block's own, so they
see the edge later than the clock pin by the tree's insertion delay. That
delay is longer at the slow corner than at the fast one, so the budget is
given for each corner. The integrator must meet, at each corner:

==================================================  ==========  ==========
outside the block, for every port                   fast (BC)   slow (WC)
==================================================  ==========  ==========
clock latency of the flop at the far side           150 to 200  265 to 325
clock-to-Q of a launching flop, at least            30          65
hold time of a capturing flop, at most              15          30
wire between that flop and the port, at least       0           0
logic and wire after its clock edge, with its       632         632
clock-to-Q or its setup, at most
==================================================  ==========  ==========

The latencies are those of the block's own tree with some room. The 16-lane
build has about 22,100 registers, six times as many as Bataan-LT, and its
tree is correspondingly deeper: in ``make pnr`` its registers see ``rx_clk``
164 to 189 ps after the pin at the fast corner and 286 to 318 ps at the slow
one. The clock-to-Q and hold figures are those of Bataan-LT's budget, and
the 632 ps are 30% of the period, the share that each side of a port has in
both blocks.

From these the block takes the port delays below. An input delay is the time
at which the input changes (minimum) or has settled (maximum). A minimum
output delay of ``-d`` means that the output must not change before ``d``
after the edge, which the block guarantees. A maximum output delay ``d``
means that the output must be valid ``d`` before the next edge.

================================  ==============
port delay                        value
================================  ==============
input, minimum, fast / slow       180 / 330
input, maximum                    957.4
output, minimum, fast / slow      -215 / -355
output, maximum                   482.4
================================  ==============

An input changes no earlier than the least latency, clock-to-Q and wire of
its corner, and settles no later than the greatest latency of either corner
plus the share. An output must hold past the greatest latency of its corner
plus the hold time, and must be valid the share before the least latency of
either corner. The maximum delays therefore hold at both corners.

One constraint file (``syn/beq_top.sdc``) serves both corners, and a minimum
delay has a value for each. The file gives the inputs their slow-corner value
and the outputs their fast-corner one, because the smaller value at both
corners would have hold repair buffer nearly every port for cases that a tree
of the same kind does not produce. Each flatters the other corner, so
sign-off in ``make pnr`` times the ports again at each corner with that
corner's own minimum delays and fails on any negative hold slack there.

A partner that does not meet the budget needs delay outside the block, on
the data or on its clock. The narrowest margin in ``make pnr`` is 15.3 ps of
hold on the outputs at the fast corner.

The budget belongs to the 16-lane build, the one that is laid out. A wider
build has a larger tree, and its budget must be taken from its own layout.

Coefficient set
---------------

The coefficient set is the FFE taps ``c(-2)`` to ``c(+FFE_POST)``, the level
``L`` and the DFE tap ``h1``. The set in use for word ``n`` is the one held in
the active coefficient registers at edge ``n``. It is sampled with the word
and travels with it, so the FFE computes word ``n`` with its taps, the DFE
slices it with thresholds from its ``L`` and ``h1``, and every MLSD window
of word ``n`` uses its ``L`` and ``h1``. A set never changes inside a word.

The active registers change only at set boundaries, each at one edge ``b``,
and the first word that uses the new set is word ``b + 1``. There are three
kinds, and one edge can be more than one of them:

- an adaptation boundary, formed by the adaptation (see Adaptation);
- a commit: the edge of an APB write of 1 to COMMIT[0] while at least one
  coefficient has been written since the last commit (a commit with nothing
  written changes nothing);
- a coefficient reset: the edge of an APB write of 1 to COMMIT[1].

Software writes coefficients into shadow registers (TAP, LEVEL and H1) and
then commits. At the commit edge every coefficient written since the last
commit loads its shadow into its active register and into its adaptation
integrator (with a zero fraction), together, and its written flag clears.
Coefficients not written keep their active values and integrators, or take
those of an adaptation boundary at the same edge. A committed coefficient
wins over an adaptation update or boundary of the same coefficient at the
same edge: the update of that coefficient at that edge is discarded.

A coefficient reset loads every coefficient's reset value into its active
register, its integrator and its shadow, clears every written flag, restarts
the fast gear and clears the set counter (see Adaptation). It wins over a
commit in the same write and over an adaptation update at the same edge.

Coefficients reset when the block resets; the formats are:

========  ===============  ==========  ===================  ===========
name      format           LSB         range                reset value
========  ===============  ==========  ===================  ===========
tap       10-bit signed    1/256       -2 to 511/256        main 256,
                                                            others 0
``L``     10-bit unsigned  y LSB / 4   0 to 1023 (0 to      128 (32.0)
                                       255.75 y LSBs)
``h1``    8-bit signed     1/128       -1 to 127/128        0
========  ===============  ==========  ===================  ===========

In the formulas below ``L`` is the register value, in quarters of a y LSB.

*Limits.* Every adapted coefficient has a lower and an upper limit (its
LIMIT register). Limits are shadowed like the coefficients: a LIMIT write
loads the shadow and marks the limit written, and the written limits load
into the limits in force at the next commit or coefficient reset edge, where
a limit written counts as a coefficient written for the rule that a commit
with nothing written changes nothing. At every commit and coefficient reset
edge, after the loads of that edge, every adapted coefficient of the new set
(committed, taken from an adaptation boundary at that edge, or held) whose
value lies outside the limits in force after the edge is clamped to them, the
upper limit first and then the lower one, so the lower limit wins where the
two cross. Its integrator takes the clamped value with a zero fraction. The
integrator of every other adapted coefficient, masked or not, is clamped at
that edge as an update clamps it (see Adaptation), because with U of 2 or
more it can run ahead of its value. Either clamp sets the coefficient's bit
of LIMIT_FLAGS and IRQ_STATUS.LIMIT one edge later, as for an update.
Updates clamp against the limits in force, so every integrator lies within
the limits in force after every edge, and every set in use lies within the
limits in force when it became active.

Registers and flags name a coefficient by its index ``c``: ``c = j + 2`` for
the tap ``c(j)`` (0 to 10, 2 is the main tap), 11 for ``L`` and 12 for
``h1``. Bits of taps that the build does not have read 0 and ignore writes.

FFE
---

The FFE has two pre-cursor taps, the main tap and ``FFE_POST`` post-cursor
taps (5 by default). With ``x(k)`` the ADC sample of symbol ``k`` (zero in an
invalid word) and ``c(j)`` the taps of the word of symbol ``k``:

``S(k) = sum over j = -2 .. FFE_POST of c(j)·x(k - j)``

``y(k) = sat9((S(k) + 64) >>> 7)``

The shift is arithmetic, so the rounding is half up, and ``sat9`` clamps to
-256 to 255. ``S`` is exact (21 bits hold every sum). The LSB of ``y`` is half
an ADC LSB. Symbols before the first word after reset count as zero samples.

Target and DFE
--------------

Both detectors use the target ``t(a, b) = L·a + P·b`` for a symbol of
amplitude ``a`` after a symbol of amplitude ``b``, where

``P = (L·h1 + 64) >>> 7``

is the post-cursor of the target in quarters of a y LSB (-1023 to 1015), like
``L``. ``L`` and ``P`` are those of the word being decided.

The DFE decides symbol ``k`` from the slicer input
``z(k) = 4·y(k) - P·a(k-1)``, in quarters of a y LSB, where ``a(k-1)`` is its
own previous decision:

``d(k) = [z(k) >= -2L] + [z(k) >= 0] + [z(k) >= 2L]``

``d(k)`` is the level index and ``a(k) = 2d(k) - 3``. The error is
``e(k) = z(k) - L·a(k)`` (14 bits hold it), and the error sign is 1 when
``e(k)`` is negative and 0 otherwise. The error-slicer bit is 1 when the
threshold compare is enabled (CTRL.THR_EN) and ``z(k) > 8·code``,
where ``code`` is ``dac_code`` as a signed number, and 0 while the compare is
disabled. ``dac_code`` and THR_EN are registered. The values sampled at edge
``m`` apply to the bits registered at edge ``m + 1``, so a write of CTRL at
edge ``c`` applies from the bits registered at edge ``c + 2``.

The previous decision crosses words. For the first valid word after reset,
``a(k-1)`` of its lane 0 is -3 (level index 0). Invalid words leave the
previous decision unchanged, so after a gap lane 0 of the next valid word
uses the last decision of the last valid word.

MLSD
----

The MLSD is a 4-state Viterbi detector whose state is the level index of the
last symbol. Each word is cut into blocks of 16 symbols (7 at 112 lanes, 1 at
16 lanes). Block ``b`` of word ``w`` is decoded on its own window of 32
symbols, ``k0 = 112w + 16b - 8`` to ``k0 + 31``: 8 warm-up symbols, the 16
symbols of the block, and 8 symbols of decision depth. The window takes the
y values of those symbols from the previous, the same and the next word,
valid or not, and the target ``L`` and ``P`` of word ``w`` alone.

At window step ``s`` (``s = 0`` to 31, symbol ``k0 + s``) the branch metric
of the transition from state ``p`` to state ``q`` is formed from the
difference

``e4 = 4·y(k0 + s) - t(2q - 3, 2p - 3)``

between the sample and the target, in quarters of a y LSB like the DFE's
error (14 bits signed hold it). Its magnitude is clipped at 252
(63 y LSBs) and

``bm = (min(|e4|, 252)^2) >> 8``

which is 0 to 248 (8 bits). Every state metric starts at 0 before step 0.
At each step, the new metric of state ``q`` is the minimum over ``p`` of the
old metric of ``p`` plus the branch metric, and ties go to the smallest
``p``. Metrics are never renormalized and fit in 13 bits. After step 31 the
window ends in the state of smallest metric, ties going to the smallest
state, and the decisions of the block are the states of that state's
surviving path at steps 8 to 23. Survivors are kept by register exchange,
and the metrics are held modulo 1,024. A surviving metric is never more than
one branch metric (248) above the smallest, so two candidates of one step
never differ by more than 496, and the sign of their 10-bit difference
decides every compare as the full values would.
The y values of the words before the first word after reset are 0.

The whole-record Viterbi that the targets name uses the same branch metric,
the same tie rules, all state metrics 0 before the first symbol of the
record and the final state of smallest metric, ties going to the smallest
state.

The saturation and the dropped bits were chosen with the reference model on
the 12 channels and a noise-stressed copy of them. Saturating the difference
below the level spacing (at 31 or 47 y LSBs) raised the MLSD errors by 5% to
a factor of five, while dropping up to 4 LSBs of the square changed the total
by less than 0.1%. The plan's block, warm-up and depth (16, 8 and 8) were
kept, because the sliding-block decisions equalled those of the whole-record
Viterbi on every record. The targets are not rounded to whole y LSBs,
because on the noise-stressed records the rounding changed the MLSD error
counts and which records meet the gain target.

Modes
-----

The MODE register selects the data port's source: DFE (0) or MLSD (1). The
mode in use follows the register through a switch and changes at the edge
that starts it. A switch starts at the
first edge ``e`` at which the register differs from the mode in use and no
switch is in progress. A write of MODE at edge ``c`` thus starts a switch at
``e = c + 1``.

- DFE to MLSD. The MLSD clock is enabled from edge ``e``. At edges
  ``e + 15`` to ``e + 46`` the data port is registered with its valid low.
  From edge ``e + 47`` it carries the MLSD path, word ``m - 42`` at edge
  ``m``. The last DFE word was ``e + 4``, registered at edge ``e + 14``, and
  the first MLSD word is ``e + 5``, so no word is lost or repeated. The
  switch is in progress from ``e`` to ``e + 46``.
- MLSD to DFE. From edge ``e`` the data port carries the DFE path, word
  ``m - 10`` at edge ``m``, with its valid. Words ``e - 42`` to ``e - 11``,
  which the DFE path passed while the MLSD path had not yet delivered them,
  are dropped. Each of them that was valid adds one to DROP_COUNT, word
  ``e - 42 + i`` at edge ``e + i`` for ``i = 0`` to 31. The MLSD clock is
  disabled from edge ``e``. The switch is in progress from ``e`` to
  ``e + 31``.

The DFE port is never interrupted by a mode change. A build without the
MLSD refuses a write of MODE = 1 with PSLVERR and keeps the register at 0.

Adaptation
----------

The adaptation is sign-error LMS. It adapts every tap except the main tap,
which only software sets, and ``L`` and ``h1``: these are the adapted
coefficients. It runs on one lane in 16 of every word.

*Adaptation words.* Word ``n`` is an adaptation word when, at edge ``n``,
``adc_valid`` is 1, ``adapt_freeze`` is 0 (both sampled at that edge) and
ADAPT_CTRL.EN is 1 (as seen by logic at that edge, so a write at edge ``c``
applies from word ``c + 1``). Nothing else of the adaptation depends on
``adc_valid`` or ``adapt_freeze``: an adaptation word already sampled is
updated even if the freeze rises after it.

*Sampled lanes.* ``V(n)`` is the number of valid words sampled since reset
before word ``n``, and the phase of word ``n`` is ``φ(n) = V(n) mod 16``.
The sampled lanes of word ``n`` are ``l = 16i + φ(n)`` for ``i = 0`` to
``LANES/16 - 1``. The phase rotates whether or not the adaptation runs, and
the monitors use the same lanes.

*Regressors.* For a sampled symbol ``k`` of word ``n``, with the DFE's
decisions and error sign for it:

- ``se = -1`` if the error sign of ``k`` is 1 (``e(k) < 0``), else ``+1``;
- ``a0 = a(k) = 2d(k) - 3``, and ``a1 = 2d(k-1) - 3`` with ``d(k-1)`` the
  DFE's own previous decision (for lane 0 the decision that the DFE used for
  it, see Target and DFE);
- ``x(k - j)`` the ADC sample as the FFE takes it (zero in an invalid word and
  before the first word after reset). For the pre-cursor taps of the last two
  lanes of a word these are lanes 0 and 1 of the next word, and for the
  post-cursor taps of the first lanes the last lanes of the previous word;
- ``r = 8·x(k - 1) - L·a1``, the residual of the previous sample in quarters
  of a y LSB, with ``L`` of word ``n`` (13 bits hold it).

The update sum of each adapted coefficient over the sampled lanes of the
word is

- tap ``c(j)``, ``j ≠ 0`` and ``j ≠ 1``: ``u = sum of -se·x(k - j)``
- tap ``c(+1)``: ``u = sum of -se·r``, or ``u = sum of -se·x(k - 1)``
  while ``h1`` is held (below)
- ``L``: ``u = sum of se·a0``
- ``h1``: ``u = sum of se·a1``

so ``|u| <= 64·LANES/16`` for a tap, ``|u| <= 3581·LANES/16`` for ``c(+1)``
(16 bits at 112 lanes) and ``|u| <= 3·LANES/16`` for ``L`` and ``h1``.

On the first valid word after reset and on the first valid word after one
or more invalid words, lane 0 adds 0 to the sums of ``c(+1)`` (both forms)
and ``h1`` when it is a sampled lane. Its ``x(k - 1)`` is a zero sample
while ``a1`` is the held decision, so its residual would be ``-L·a1`` (up to
``3L``) and would bias ``c(+1)`` after every gap. Its terms of the other
post-cursor taps reach into the invalid word and are 0 already, and its
terms of ``L`` and the pre-cursor taps are kept.

*Held h1.* At the update edge ``u``, ``h1`` is held when its ADAPT_MASK bit
(bit 12) is 1, or when the integer part of its integrator (see
Integrators), ``floor(I / 2^F)`` as it stands after edge ``u - 1``, equals
its lower or its upper limit in force. The mask bit and the limits are those
seen by logic at edge ``u``, the same that mask and clamp the update of
``h1``, so a commit at edge ``u - 1`` that loads limits or clamps ``h1``
counts from the update at ``u``. ``h1`` at a limit is held even when its
update points back inside, because the select then compares registers only
and waits for no sum.

The tap ``c(+1)`` regresses on the residual because ``x(k - 1)`` is nearly a
multiple of ``a(k - 1)``. On ``x(k - 1)`` the pair ``c(+1)`` and ``h1`` can
only move together along one direction whose gradient is the small noise
correlation of neighbouring samples, and on the 12 channels that direction
did not converge within 2^20 symbols. The residual leaves the fixed point
unchanged, because ``h1`` already drives the correlation of ``se`` with
``a1`` to zero. While ``h1`` is held, by its mask or by a limit, that no
longer holds, and ``c(+1)`` on the residual would not take the post-cursor
that the held ``h1`` leaves, so it falls back to ``x(k - 1)``. On a pulse
of [1, 0.75, 0.25, 0.08] with ``h1`` held at an upper limit of 0.5,
``c(+1)`` on the residual ended at -54 instead of the -61 of a masked
``h1``, 0.19 dB worse, and with ``h1`` held at a lower limit of 0.78 it ran
to its own limit of -512, 14 dB worse. With the select above both runs end
where the masked runs do (``make adapt-study``).

*Integrators.* Every adapted coefficient has an integrator ``I`` with
``F = 20`` fraction bits below the coefficient's LSB; the coefficient it
stands for is ``floor(I / 2^F)``. At the update edge ``n + 11`` of an
adaptation word, every adapted coefficient whose bit in ADAPT_MASK is 0
takes

``I' = I + ((u·2^F) >>> (mu + G))``

where ``mu`` is the gear's step shift (0 to 15), ``G = 2`` for the taps and
``G = 0`` for ``L`` and ``h1``, and the shift is arithmetic (rounding toward
minus infinity). ``I'`` is then clamped to
the coefficient's limits ``lo`` and ``hi`` (its LIMIT register): above
``hi·2^F + 2^F - 1`` it becomes that value, then below ``lo·2^F`` it becomes
``lo·2^F``, so the lower limit wins where the two cross. A clamp sets the
coefficient's bit of LIMIT_FLAGS, except where a commit or coefficient
reset at that edge discards the update. Masked coefficients keep ``I``. The
mask, the limits in force and U are those seen by logic at the update edge.
A commit or coefficient reset at the same edge clamps the new set to the
limits it loads (see Coefficient set).

*Set boundaries.* A set counter counts adaptation words at their update
edges. The update edge of an adaptation word is an adaptation boundary when
the count before it plus one is at least ``U = 2^ADAPT_CTRL.U_LOG2``; the
counter then returns to 0, and otherwise adds one. At an adaptation boundary
every adapted coefficient, masked or not, loads the floor of its integrator
after the edge over ``2^F`` (``I'`` where updated, ``I`` where masked) into
its active register, unless a commit or coefficient reset at that edge loads
it. Updates and commits keep every integrator, masked or not, within the
limits in force (see Coefficient set), so a boundary never loads a value
outside them.

*Gears.* A fast-set counter counts adaptation boundaries up to FAST_SETS.
The update at edge ``u`` takes the gear that logic sees at edge ``u - 1``:
the step shift is ADAPT_GEAR.MU_FAST (fast gear) if the fast-set count is
below ADAPT_GEAR.FAST_SETS, else ADAPT_GEAR.MU_SLOW (slow gear), the count
and the fields all as they stand after edge ``u - 2``. A boundary, a restart
or an ADAPT_GEAR write at edge ``u - 1`` thus acts from the update at
``u + 1``. Reset, a coefficient reset and any write of ADAPT_GEAR set the
counter to 0 at their edge, over a boundary at the same edge. The gear is
taken one edge early because the shift, the add and the clamp fill the
update cycle.

The ADAPT_GEAR reset values suit U = 1. FAST_SETS counts sets, so software
that sets a larger U divides FAST_SETS by U to keep the fast gear as long
in words. On the 12 channels, U = 2 and 4 with FAST_SETS 3072 and 1536 end
0.05 to 0.77 dB above the MMSE after 2^20 symbols, while with FAST_SETS left
at 6144 the fast gear outlasts the record and the worst channel ends 3.6
and 4.2 dB above it (``make adapt-sweep``).

*Starting L.* Software may commit a starting ``L`` before it enables the
adaptation, for example from its own gain control. The adaptation converges
from any starting ``L`` from 0 to 1.5 times the level of the channel (the
``L`` of its MMSE set). Above that range the thresholds ``2L`` lie beyond the
outer level, every symbol is decided as ±1, and sign-error LMS has no drift
in ``L``. On the 12 channels, whose MMSE levels are 127 to 129, the
adaptation from a starting ``L`` of 0 and of 192 ends 0.05 to 0.81 dB above
the MMSE after 2^20 symbols, and from 224 two channels stay more than 18 dB
above it (``make adapt-study``).

Adaptation results are not exact copies of an ideal LMS: the model of the
block replays these rules, and a change of any of them is a change of this
specification.

The rule, ``G`` and the gear reset values were chosen with the reference
model on the 12 channels (``make adapt-study``). From the reset coefficients
and with the reset gears, the MSE of the last monitor window within 2^20
symbols lies 0.10 to 0.63 dB above the floating-point MMSE. With ``c(+1)`` on
``x(k - 1)`` and the best step shifts and gears that we found, sign-error LMS
came within 1 dB on 6 of the channels and LMS on the error value saturated
to 4 bits on 4, because it diverged on some channels. LMS on the saturated
error with ``c(+1)`` on the residual also met the target, with less margin
and 7 small multipliers a coefficient.

Monitors
--------

The monitors measure the sampled lanes of the adaptation: the mean-squared
error estimate, the DFE/MLSD disagreement and the settled flag.

*Windows.* MON_CTRL.EN starts the monitor. Its word count is control
state and counts outside the monitor's clock gate. At edge ``n + 10`` the monitor
takes word ``n``: if EN is 0 (as seen by logic at that edge) its word count
returns to 0; otherwise a valid word takes the position ``q`` = count mod
``2^P`` and the count adds one, where ``W`` = MON_CTRL.WIN_LOG2 and ``P`` is
the larger of W and MON_CTRL.PERIOD_LOG2. A valid word with ``q < 2^W`` is a
window word, and the one with ``q = 2^W - 1`` is the last of its window. A
window whose EN falls before its last word gives no result. With
PERIOD_LOG2 at or below WIN_LOG2 the windows follow each other. WIN_LOG2 and
PERIOD_LOG2 are those seen by logic at edge ``n + 10``, and software changes
them only while EN is 0.

*Error.* For each sampled lane of a window word,
``e = 4·y(k) - P·a(k-1) - L·a(k)`` with the word's ``L`` and ``P`` and the
DFE's decisions (the DFE's ``e(k)``, in quarters of a y LSB). ``|e|`` is
saturated at 1,023 and squared (20 bits). MSE is the sum of the squares over
the window (the window words from the last word with ``q = 0`` up to word
``n``), saturated at ``2^32 - 1``; it loads at edge ``n + 12`` for the
window's last word ``n``, and MON_STATUS.WINDOWS adds one at the same edge.
If the sum is above MSE_THR as seen by logic at edge ``n + 12``,
IRQ_STATUS.MSE is set at edge ``n + 13``. The
mean-squared error per sample in y LSBs squared is MSE divided by
``16·2^W·LANES/16``.

*Disagreement.* The data port registers word ``n`` at edge ``n + 42`` when
it carries the MLSD path. For every window word that the data port carries
with its valid high from the MLSD path, every sampled lane whose data port
decision differs from the DFE decision adds one. DISAGREE loads the count of
a window at edge ``n + 44`` for its last word ``n``. Window words that the
data port does not carry from the MLSD path (DFE mode, a switch, a dropped
word) add nothing.

*Settled.* Reference values of the adapted coefficients are kept. At edge
``b + 1`` after an adaptation boundary ``b``, if every adapted coefficient's
active value is within 1 of its reference, both read in the coefficient's own
format (``L`` unsigned, taps and ``h1`` signed), a settle count adds one
(saturating at 65,535) and the settled flag is set if the count after it is
at least SETTLE_CTRL.SETS (it keeps its value if not). If any coefficient is
further away, the references load the active values, the count returns to 0
and the flag clears. At edge ``b + 1`` after a commit or coefficient reset
``b`` the references load the active values, the count returns to 0 and the
flag clears, over an adaptation boundary at ``b``. The flag reads in
ADAPT_STATUS.SETTLED, and its rise sets IRQ_STATUS.SETTLED one edge later.

Interrupts
----------

IRQ_STATUS has three sticky bits, each set by its event and cleared by a
write of 1 to it; an event at the edge of the clearing write wins:

- SETTLED, at the edge after the settled flag rises;
- LIMIT, at edge ``n + 12`` when the update of word ``n`` clamped any
  coefficient, and at edge ``b + 1`` when a commit or coefficient reset at
  edge ``b`` clamped any; LIMIT_FLAGS sets the coefficient's bit at the same
  edge;
- MSE, at edge ``n + 13`` when the window ending with word ``n`` summed
  above MSE_THR.

``irq`` is registered: after edge ``m + 1`` it is 1 when any bit of
IRQ_STATUS and IRQ_ENABLE is 1 in both after edge ``m``.

Clock gating
------------

The register groups below load only under their enables, through the clock
gate wrapper (``test_en`` holds every gate open) or as register enables.
Each group's enable is visible at the top level under the net name given,
for the testbench's power counts:

=========================  ====================  ==========================================
group                      net in ``beq_top``    loads only
=========================  ====================  ==========================================
MLSD                       ``beq_gate_mlsd``     while the mode in use is MLSD, from the
                                                 start of a switch to it to the start of a
                                                 switch away
adaptation update path     ``beq_gate_adapt``    for adaptation words between their sampling
                                                 and update edges, at a commit or
                                                 coefficient reset edge (the valid-word
                                                 phase, the previous word's last samples,
                                                 the flags of the words in flight and the
                                                 status and event flops load outside the
                                                 group)
monitors                   ``beq_gate_mon``      for window words between their monitor and
                                                 result edges, and at settle edges (the
                                                 word count and the count of edges a window
                                                 word keeps the gate open load outside the
                                                 group)
threshold compare          ``beq_gate_thr``      at every edge at which CTRL.THR_EN, as
                                                 seen by logic at that edge or at one of
                                                 the two edges before, is 1
=========================  ====================  ==========================================

The value of a net in the cycle that ends at edge ``m`` enables the loads at
``m``. Each enable is formed from ports and from registers outside the group
it enables, so a group never holds the state that opens it. ``beq_gate_adapt`` may be 1 there only if an adaptation word was
sampled at an edge from ``m - 11`` to ``m``, or a commit or coefficient
reset completes at ``m``. ``beq_gate_mon`` may be 1 only for a window word
``n`` with ``n + 10 <= m <= n + 44``, at a settle edge or at an edge where
MON_CTRL.EN changes. The targets: ``beq_gate_mlsd`` is 0 in every cycle in
DFE mode outside a switch, and ``beq_gate_adapt`` is 0 in every cycle from
12 edges after the last adaptation word, except in the cycle that ends at a
commit or coefficient reset edge.

For the coefficient checks the testbench reads the active set at the FFE's
input under the nets ``beq_coef_taps``, ``beq_coef_level`` and
``beq_coef_h1`` of ``beq_top``. ``beq_coef_taps`` has ``10·(FFE_POST + 3)``
bits with ``c(j)`` at ``[10(j+2)+9 : 10(j+2)]``, ``beq_coef_level`` has 10
bits and ``beq_coef_h1`` 8, and each net holds the active
register after the edge.

Registers
---------

All registers are 32 bits at word-aligned byte offsets. PREADY is 1 in every
cycle outside reset, so every access completes in its access phase. The
block decodes the access in its setup phase, so PADDR, PWRITE and PWDATA
must hold from the setup phase to the end of the access phase, as APB3
requires, and two accesses complete at least two edges apart. PSLVERR
is 1 for an access to an unmapped offset (a read returns 0 and a write does
nothing), for a write to a read-only register (which does nothing) and for a
refused write as given above. A write takes effect at the edge of its access
phase, and logic that reads the register sees the new value from the next
cycle. A read returns the value that the register holds in its access phase,
after the edge before the one that completes it. Unlisted bits read 0. Taps that the build does not have, their
LIMIT words and their bits of ADAPT_MASK and LIMIT_FLAGS read 0 and ignore
writes without an error. A W1C bit clears where a write has a 1 and keeps its
value where the write has a 0.

======  ============  ====  ====================================================
offset  name          type  fields (reset value)
======  ============  ====  ====================================================
0x000   ID            RO    0x42455110: [31:8] "BEQ", [7:4] major version (1),
                            [3:0] minor version (0)
0x004   BUILD         RO    [7:0] LANES, [11:8] FFE_POST, [12] MLSD built,
                            [19:16] FFE taps (FFE_POST + 3)
0x008   CTRL          RW    [0] THR_EN (1)
0x00C   MODE          RW    [0] MODE, 1 MLSD, 0 DFE (1 where the MLSD is built)
0x010   STATUS        RO    [0] mode in use, [1] switch in progress
0x014   DROP_COUNT    RW    [31:0] dropped valid words, saturating. A write sets
                            it to 0, and a word dropped at the edge of the write
                            is counted after it.
0x020   COMMIT        WO    [0] write 1 to commit the written coefficients,
                            [1] write 1 to reset every coefficient (see
                            Coefficient set); reads 0
0x024   ADAPT_CTRL    RW    [0] EN adaptation enable (0), [6:4] U_LOG2, a set
                            every ``2^U_LOG2`` adaptation words (0)
0x028   ADAPT_GEAR    RW    [3:0] MU_FAST (6), [7:4] MU_SLOW (10), [31:16]
                            FAST_SETS (6144); a write restarts the fast gear
0x02C   ADAPT_MASK    RW    [12:0] one bit a coefficient index, 1 holds the
                            coefficient's integrator (0); bit 2 (the main tap)
                            reads 0
0x030   ADAPT_STATUS  RO    [0] ADAPTING, after edge ``m`` EN as seen by logic
                            at ``m`` is 1 and ``adapt_freeze`` sampled at ``m``
                            is 0, [1] SLOW gear, [2] SETTLED
0x034   LIMIT_FLAGS   W1C   [12:0] one bit a coefficient index, set when an
                            update, commit or coefficient reset of the
                            coefficient was clamped (0); bit 2
                            (the main tap) reads 0
0x038   SETTLE_CTRL   RW    [15:0] SETS, boundaries without a move of more
                            than 1 before the flag sets (64)
0x03C   MON_CTRL      RW    [0] EN monitor enable (0), [11:8] WIN_LOG2 (10),
                            [15:12] PERIOD_LOG2 (10)
0x040   TAP0..10      RW    one word per tap at 0x040 + 4j for ``c(j - 2)``:
                            [9:0] shadow on write, active value on read,
                            sign-extended to 32 bits
0x070   LEVEL         RW    [9:0] ``L``, shadow on write, active on read
0x074   H1            RW    [7:0] ``h1``, shadow on write, active on read,
                            sign-extended
0x078   IRQ_STATUS    W1C   [0] SETTLED, [1] LIMIT, [2] MSE (0)
0x07C   IRQ_ENABLE    RW    [2:0] one bit each IRQ_STATUS bit (0)
0x080   MSE           RO    [31:0] sum of squared errors of the last window (0)
0x084   DISAGREE      RO    [31:0] DFE/MLSD disagreements of the last window
                            (0)
0x088   MSE_THR       RW    [31:0] threshold of IRQ_STATUS.MSE (0xFFFFFFFF)
0x08C   MON_STATUS    RO    [15:0] WINDOWS, windows completed, wrapping (0)
0x0C0   LIMIT0..12    RW    one word a coefficient index at 0x0C0 + 4c, shadow
                            on write, limits in force on read: [9:0] lower
                            limit, [25:16] upper limit, signed for taps
                            (0x01FF0200), unsigned for ``L`` (0x03FF0000);
                            for ``h1`` [7:0] lower and [23:16] upper, signed
                            (0x007F0080); the main tap's word reads 0 and
                            ignores writes without an error
======  ============  ====  ====================================================

A read of a coefficient or LIMIT register returns the active value or the
limits in force, so a written value reads back only after its commit.

Reset
-----

``rx_rst_n`` resets the whole block. It asserts asynchronously and is
released through a two-flop synchronizer, so the block leaves reset at the
second rising edge after ``rx_rst_n`` rises. While in reset, PREADY is 0, no
APB access completes, ``adc_data`` is not sampled and every valid output is
0. After reset every register holds its reset value, the coefficient set is
the reset set, the mode in use is the MODE reset value, the FFE history holds
zero samples and the DFE's previous decision is level index 0. The
integrators hold the reset set with zero fractions, the set, fast-set,
settle and monitor counts are 0, the settle references are the reset set
and ``V`` starts at 0 with the first word after reset. The first word
after reset can be sampled, and the first APB access can complete, at the
first edge after the block leaves reset.

Build options
-------------

==============  =======  ==============================================
parameter       default  meaning
==============  =======  ==============================================
``LANES``       112      lanes a word, 16 to 112 in steps of 16
``MLSD``        1        MLSD built (1) or DFE only (0)
``FFE_POST``    5        post-cursor FFE taps, 2 to 8
==============  =======  ==============================================

An illegal value stops elaboration with an error that names the parameter.
The shipped builds are the default, ``MLSD = 0`` and ``LANES = 16``.

Where requests meet
-------------------

=========================================  =================================
meeting                                    outcome
=========================================  =================================
COMMIT write and a word sampled at the     the word uses the old set, the
same edge                                  next word the new one
tap write after a write of the same tap,   the later value is committed
before the commit
MODE write during a switch                 the switch completes, then a new
                                           switch starts if the register
                                           differs from the mode in use
DROP_COUNT write and a dropped word at     counter reads 1 after the edge
the same edge
CTRL write and a word at the threshold     bits registered at ``c + 1`` use
stage                                      the old enable, from ``c + 2``
                                           the new one
``adc_valid`` low during a switch          the switch timing is unchanged,
                                           invalid words keep their valid
                                           low on the port
reset during an APB access                 the access does not complete,
                                           PREADY is 0 from the reset edge
commit and adaptation boundary at one      committed coefficients load their
edge                                       shadows, the others the boundary's
                                           values
commit and update of the same              the commit wins, the update of
coefficient at one edge                    that coefficient is lost
COMMIT write with both bits 1              the coefficient reset wins
ADAPT_GEAR write and a fast-gear           the fast-set count is 0 after the
boundary at one edge                       edge
``adapt_freeze`` rising after an           the word already sampled is still
adaptation word is sampled                 updated at its update edge
MON_CTRL.EN falling inside a window        the window gives no result
W1C write and a setting event at one edge  the bit is 1 after the edge
LIMIT write below the value in use         the set in use and its limits
                                           are unchanged until the next
                                           commit, which loads the limit and
                                           clamps the coefficient to it
commit of a value beyond its limit         the value is clamped at the
                                           commit edge and flagged
=========================================  =================================
