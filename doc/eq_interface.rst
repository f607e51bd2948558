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
``adapt_freeze``     in   1            adaptation freeze level (no effect yet)
``psel``             in   1            APB3
``penable``          in   1            APB3
``pwrite``           in   1            APB3
``paddr``            in   12           APB3 byte address
``pwdata``           in   32           APB3
``prdata``           out  32           APB3
``pready``           out  1            APB3, low while the block is in reset
``pslverr``          out  1            APB3
``irq``              out  1            interrupt, level (held 0 in this version)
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
=====================================  ==================  =======

The valid outputs carry ``adc_valid`` of the word through the same delay,
except during a mode switch (see Modes). The block takes a word every cycle
and never stalls.

A word sampled with ``adc_valid`` low is an invalid word. It enters the
datapath as 112 zero samples, so the FFE of the neighbouring valid words sees
zeros in its place. The contents of a port while its valid is low are not
specified.

Coefficient set
---------------

The coefficient set is the FFE taps ``c(-2)`` to ``c(+FFE_POST)``, the level
``L`` and the DFE tap ``h1``. The set in use for word ``n`` is the one held in
the active coefficient registers at edge ``n``. It is sampled with the word
and travels with it, so the FFE computes word ``n`` with its taps, the DFE
slices it with thresholds from its ``L`` and ``h1``, and every MLSD window
of word ``n`` uses its ``L`` and ``h1``. A set never changes inside a word.

Software writes coefficients into shadow registers (TAP, LEVEL and H1) and
then writes 1 to COMMIT. The commit loads every coefficient written since the
last commit into the active set at the edge of the COMMIT access, so the
first word that uses it is the word sampled at the next edge. Coefficients
not written since the last commit keep their active values.

========  ==============  ======  ==================  ===========
name      format          LSB     range               reset value
========  ==============  ======  ==================  ===========
tap       8-bit signed    1/64    -2 to 127/64        main 64,
                                                      others 0
``L``     8-bit unsigned  y LSB   0 to 255            32
``h1``    8-bit signed    1/128   -1 to 127/128       0
========  ==============  ======  ==================  ===========

FFE
---

The FFE has two pre-cursor taps, the main tap and ``FFE_POST`` post-cursor
taps (5 by default). With ``x(k)`` the ADC sample of symbol ``k`` (zero in an
invalid word) and ``c(j)`` the taps of the word of symbol ``k``:

``S(k) = sum over j = -2 .. FFE_POST of c(j)·x(k - j)``

``y(k) = sat9((S(k) + 16) >>> 5)``

The shift is arithmetic, so the rounding is half up, and ``sat9`` clamps to
-256 to 255. ``S`` is exact (19 bits hold every sum). The LSB of ``y`` is half
an ADC LSB. Symbols before the first word after reset count as zero samples.

Target and DFE
--------------

Both detectors use the target ``t(a, b) = L·a + P·b`` for a symbol of
amplitude ``a`` after a symbol of amplitude ``b``, where

``P = (L·h1 + 64) >>> 7``

is the post-cursor of the target in y LSBs (-255 to 253). ``L`` and ``P`` are
those of the word being decided.

The DFE decides symbol ``k`` from the slicer input ``z(k) = y(k) - P·a(k-1)``,
where ``a(k-1)`` is its own previous decision:

``d(k) = [z(k) >= -2L] + [z(k) >= 0] + [z(k) >= 2L]``

``d(k)`` is the level index and ``a(k) = 2d(k) - 3``. The error sign is 1
when ``z(k) - L·a(k)`` is negative and 0 otherwise. The error-slicer bit is 1
when the threshold compare is enabled (CTRL.THR_EN) and ``z(k) > 2·code``,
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
of the transition from state ``p`` to state ``q`` is

``e = y(k0 + s) - t(2q - 3, 2p - 3)``

``bm = (min(|e|, 63)^2) >> 4``

which is 0 to 248 (8 bits). Every state metric starts at 0 before step 0.
At each step, the new metric of state ``q`` is the minimum over ``p`` of the
old metric of ``p`` plus the branch metric, and ties go to the smallest
``p``. Metrics are never renormalized and fit in 13 bits. After step 31 the
window ends in the state of smallest metric, ties going to the smallest
state, and the decisions of the block are the states of that state's
surviving path at steps 8 to 23. Survivors are kept by register exchange,
and the metrics are held modulo 4,096. Two candidates of one step never
differ by more than 1,984, so the sign of their 12-bit difference decides
every compare as the full values would.
The y values of the words before the first word after reset are 0.

The whole-record Viterbi that the targets name uses the same branch metric,
the same tie rules, all state metrics 0 before the first symbol of the
record and the final state of smallest metric, ties going to the smallest
state.

The saturation and the dropped bits were chosen with the reference model on
the 12 channels and a noise-stressed copy of them. Saturating ``|e|`` below
the level spacing ``2L`` (at 31 or 47) raised the MLSD errors by 5% to a
factor of five, while dropping up to 4 LSBs of the square changed the total
by less than 0.1%. The plan's block, warm-up and depth (16, 8 and 8) were
kept, because the sliding-block decisions equalled those of the whole-record
Viterbi on every record.

Modes
-----

The MODE register selects the data port's source: DFE (0) or MLSD (1). The
mode in use follows the register through a switch. A switch starts at the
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
  are dropped. Each of them that was valid adds one to DROP_COUNT, at the
  edges ``e`` to ``e + 31``. The MLSD clock is disabled from edge ``e``. The
  switch is in progress from ``e`` to ``e + 31``.

The DFE port is never interrupted by a mode change. A build without the
MLSD refuses a write of MODE = 1 with PSLVERR and keeps the register at 0.

Registers
---------

All registers are 32 bits at word-aligned byte offsets. PREADY is 1 in every
cycle outside reset, so every access completes in its access phase. PSLVERR
is 1 for an access to an unmapped offset (a read returns 0 and a write does
nothing), for a write to a read-only register (which does nothing) and for a
refused write as given above. A write takes effect at the edge of its access
phase, and logic that reads the register sees the new value from the next
cycle. Unlisted bits read 0. Taps that the build does not have read 0 and
ignore writes without an error.

======  ==========  ====  ====================================================
offset  name        type  fields (reset value)
======  ==========  ====  ====================================================
0x000   ID          RO    0x42455101: [31:8] "BEQ", [7:4] major version (0),
                          [3:0] minor version (1)
0x004   BUILD       RO    [7:0] LANES, [11:8] FFE_POST, [12] MLSD built,
                          [19:16] FFE taps (FFE_POST + 3)
0x008   CTRL        RW    [0] THR_EN (1)
0x00C   MODE        RW    [0] MODE, 1 MLSD, 0 DFE (1 where the MLSD is built)
0x010   STATUS      RO    [0] mode in use, [1] switch in progress
0x014   DROP_COUNT  RW    [31:0] dropped valid words, saturating. A write sets
                          it to 0, and a word dropped at the edge of the write
                          is counted after it.
0x020   COMMIT      WO    [0] write 1 to commit the written coefficients,
                          reads 0
0x040   TAP0..10    RW    one word per tap at 0x040 + 4j for ``c(j - 2)``:
                          [7:0] shadow on write, active value on read,
                          sign-extended to 32 bits
0x070   LEVEL       RW    [7:0] ``L``, shadow on write, active on read
0x074   H1          RW    [7:0] ``h1``, shadow on write, active on read,
                          sign-extended
======  ==========  ====  ====================================================

A read of a coefficient register returns the active value, so a written value
reads back only after its commit.

Reset
-----

``rx_rst_n`` resets the whole block. It asserts asynchronously and is
released through a two-flop synchronizer, so the block leaves reset at the
second rising edge after ``rx_rst_n`` rises. While in reset, PREADY is 0, no
APB access completes, ``adc_data`` is not sampled and every valid output is
0. After reset every register holds its reset value, the coefficient set is
the reset set, the mode in use is the MODE reset value, the FFE history holds
zero samples and the DFE's previous decision is level index 0. The first word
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
=========================================  =================================
