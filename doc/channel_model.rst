Channel and front-end model
===========================

The testbench replaces the analog front end with a behavioural model,
``blt_afe_model``. It takes the partner transmitter's symbols and driver
coefficients, passes them through the partner FFE, a UI-spaced channel pulse
response, one crosstalk aggressor and seeded noise, and slices the result
into the decisions and error-slicer bits that the block sees on ``afe_dec``
and ``afe_err``. The Python reference model computes the same arithmetic, and
the two produce the same symbol record bit for bit. Every quantity is an
integer, so there is no rounding to agree on.

We keep the model at the symbol level. There is no clock recovery and no
sampling phase, because the pulse response tables are already sampled at
the chosen phase.

Ports and timing
----------------

=============  =====  =====  ====================================================
port           dir    width  description
=============  =====  =====  ====================================================
``clk``        in     1      ``rx_clk``
``rst_n``      in     1      model reset, active low, asynchronous
``tx_sym``     in     224    partner word, gray code, lane 0 first in time
``coef``       in     28     partner driver coefficients in effect for the word on
                             ``tx_sym``, tap ``t`` at ``[7t+6:7t]``, two's
                             complement, c(-2), c(-1), c(0), c(+1)
``dac_code``   in     7      error-slicer threshold code from the block
``dec``        out    224    level index per lane, registered
``err``        out    112    error-slicer bit per lane, registered
=============  =====  =====  ====================================================

Edge 0 is the first rising edge of ``clk`` with ``rst_n`` high. At edge
``k`` the model samples ``tx_sym`` as word ``k`` together with ``coef`` and
``dac_code``, and registers ``dec`` and ``err`` for word ``k - 1``. The
partner FFE and the precursors of the channel need symbols of word ``k`` to
finish word ``k - 1``, which is why the data path has one word of delay.

- A partner word sampled at edge ``k`` appears on ``dec`` after edge
  ``k + 1``, and a block that registers ``afe_dec`` sees it at edge ``k + 2``.
- The code sampled at edge ``k`` sets the threshold of the ``err`` bits
  registered at the same edge, so ``err`` follows ``dac_code`` by one cycle.
- At edge 0 the outputs are registered as 0. While ``rst_n`` is low the
  outputs are 0 and the history is cleared, so every symbol before edge 0
  counts as silence.

We number record rows by the edge that registers them. Row ``k`` holds word
``k - 1`` and row 0 is empty.

Partner FFE
-----------

Symbol ``n = 112w + l`` is lane ``l`` of word ``w``. Its amplitude
``x[n]`` is -3, -1, +1 or +3 for levels 0 to 3 (gray codes 00, 01, 11, 10).
The driver output is

``v[n] = c(-2)·x[n+2] + c(-1)·x[n+1] + c(0)·x[n] + c(+1)·x[n-1]``

where the coefficients are those sampled with word ``w``, the word of symbol
``n`` itself. A coefficient change therefore takes effect at the first
symbol of its word, and the symbols around the boundary mix old and new taps
exactly as a real driver would. Symbols and driver outputs before symbol 0 are
0.

Channel
-------

The sample of symbol ``n`` is

``y[n] = Σ h[t]·v[n-t] + Σ q[j]·a[n-j] + e[n]``

with ``t`` from ``-P`` to the last postcursor and ``j`` from 0 to the end of
the crosstalk table. ``h`` is the pulse response, ``P`` its number of
precursor taps, ``q`` the crosstalk response, ``a`` the aggressor amplitude
and ``e`` the noise. ``P`` is at most 100, and the last postcursor is at most
223.

The aggressor sends PRBS15 (x^15 + x^14 + 1, every bit 1 at the start,
``b[m] = b[m-15] XOR b[m-14]``, period 32,767). Aggressor symbol ``n`` takes
``b[(2n + s) mod 32767]`` as its gray MSB and the following bit of the period
as its LSB, where ``s`` is the channel's aggressor offset. Its amplitude
follows the same gray map as the partner's. Aggressor symbols before symbol 0
are 0. The aggressor has no FFE.

Noise
-----

The noise is a function of the seed ``S`` and the symbol index alone, so any
part of a record can be rebuilt without running from the start. In unsigned
64-bit arithmetic, wrapping on overflow:

1. ``z = S + (n + 1)·0x9E3779B97F4A7C15``
2. ``z = (z XOR (z >> 30))·0xBF58476D1CE4E5B9``
3. ``z = (z XOR (z >> 27))·0x94D049BB133111EB``
4. ``z = z XOR (z >> 31)``

The noise is Gaussian to 7.08 standard deviations. We take the top bit of
``z`` as the sign and its low 63 bits ``t`` as the two-sided tail
probability ``p = t / 2^63`` of the magnitude, and map ``p`` to the
magnitude through a table of the inverse normal CDF. The table is made by
``dv/model/gen_noise_table.py`` with SciPy and written to
``dv/tb/blt_noise_table.svh``, which the SystemVerilog model includes and the
Python model parses, so both use the same integers.

- The table has a row for each octave of ``p``, from ``[1/2, 1)`` down to
  ``[2^-40, 2^-39)``. The octave ``e`` is the number of leading zeros of
  ``t`` in 63 bits.
- Each row holds 65 knots, the magnitudes at ``p = 2^-(e+1)·(1 + k/64)``
  for ``k`` from 0 to 64, in 1/4096 of a standard deviation and rounded to
  the nearest integer.
- The 6 bits below the leading one of ``t`` select the segment ``k``, and
  the next 16 bits ``f`` interpolate between its knots:
  ``g = (K[k]·(65536 - f) + K[k+1]·f) >> 16``.
- A ``t`` below ``2^23`` (``p < 2^-40``) takes the first knot of the last
  row, 28,991 (7.08 standard deviations). This is the bound of the noise.

The noise is ``e[n] = (±g·M + 2048) >> 12`` with an arithmetic shift, so
the channel's ``noise_mul`` value ``M`` is the standard deviation in sample
units (1/1024 of a code). Over 2^22 samples the mean is within 0.002 and the
standard deviation within 0.3% of their nominal values. The tail beyond 6
standard deviations holds 2.0e-9 of the samples, as for a Gaussian. A hit
ratio of 2^-20 sits at 4.8 standard deviations, well inside the table, so
the edges at n = 20 are set by the Gaussian tail and not by the bound.

The model tests check the mean, the standard deviation and the tails at 1 to
4 standard deviations on 2^22 samples. The tails at 5.5 to 7 standard
deviations are checked on 2^20 samples whose 24 top bits of ``t`` are
cleared, which draws them evenly from the lowest 2^-24 of ``p``.

Slicers
-------

The data slicers track the partner setting as an ideal gain and threshold
loop would. The main cursor of the combined response is

``g0 = h[2]·c(-2) + h[1]·c(-1) + h[0]·c(0) + h[-1]·c(+1)``

taken with the coefficients of the symbol's own word. The level index is the
number of the thresholds ``-2·g0``, 0 and ``2·g0`` that ``y[n]`` is strictly
above.

The error slicer compares against the DAC. Code ``d`` (-64 to 63) sets the
threshold to ``1024·d`` sample units, and the error bit is 1 when ``y[n]`` is
strictly above it. The receive gain is fixed per channel, so a code means the
same voltage at every partner setting and eye heights compare across
settings.

Channel files
-------------

A channel is a text file, read by the testbench with ``$fgets`` and
``$sscanf``. Lines starting with ``#`` are comments, and the first of them
names the generator. Every other line is a key and an integer.

================  ==========================================================
key               value
================  ==========================================================
``name``          channel name (a word, not an integer)
``pulse_pre``     number of precursor taps ``P``
``pulse``         one line per tap of ``h``, from ``h[-P]`` up, at most 96
``xtalk``         one line per tap of ``q``, from ``q[0]`` up, at most 96
``xtalk_offset``  aggressor offset ``s``, 0 to 32,766
``noise_mul``     noise standard deviation ``M`` in sample units, 0 for none
================  ==========================================================

Without ``+CHANNEL`` the model uses its own benign channel, with
``P = 1``, ``h = 6, 410, 20, 4``, no crosstalk and no noise. It gives clean
PAM4 decisions up to preset 2 and clean PAM2 bits whenever c(0) is well above
the sum of the other magnitudes, which covers every preset. Handshake tests
use it.

Plusargs and the record
-----------------------

=======================  ==========================================================
plusarg                  meaning
=======================  ==========================================================
``+CHANNEL=path``        channel file, the benign channel when absent
``+NOISE_SEED=n``        noise seed ``S`` (1)
``+AFE_RECORD=path``     write the symbol record to this file
``+AFE_RECORD_FROM=k``   first row written (1)
``+AFE_RECORD_ROWS=n``   number of rows written, 0 for all (0)
=======================  ==========================================================

A record line holds the row number, the code sampled at that edge (decimal),
the coefficients of the row's word (7 hex digits, tap ``t`` at bits
``[7t+6:7t]``), ``dec`` (56 hex digits), ``err`` (28 hex digits) and the 112
samples in decimal, lane 0 first. A record of one eye window at ``n = 10`` is
about 20 MB. The Python replay reads it and recomputes the error bits at the
codes of the specified binary search, so the block's heights can be checked on
the very samples it saw.

Channel set
-----------

The twelve channels in ``dv/tests/cases/channels`` span 10 to 30 dB of loss
at Nyquist (26.5625 GHz) in equal steps. The generator builds each one the
same way.

- The insertion loss in dB is ``L·(0.3·sqrt(f/fN) + 0.7·f/fN)``, with ``L``
  the loss at Nyquist, made minimum phase through the real cepstrum.
- Every third channel (ch03, ch06, ch09, ch12) adds a 3% reflection at 9 + 2
  to 20 UI, beyond the reach of the FFE.
- The receiver has a CTLE with one zero and poles at fN and 2·fN. Its peaking
  at Nyquist is fixed per channel (8 to 17 dB) at the lowest value that gives
  the best statistical eye over a coarse grid of partner settings.
- After the CTLE the receiver has a fixed three-tap FFE (main cursor and two
  postcursors) that least-squares every tap but the main cursor. This stands
  for the receive equalization of a DSP receiver, adapted once per channel.
- The pulse is sampled at its peak and scaled so that ``h[0]`` is 474. Preset
  0 then puts the outer levels at 55.5 codes, inside the DAC range. Taps
  below 0.3% of the peak at the end of the pulse are dropped.
- The crosstalk response is the derivative of a pulse through half the loss
  and the same CTLE, sampled 0.4 UI off the victim's phase and scaled to
  0.4 codes rms.
- The noise is referred to the receiver input at 0.008 of the transmit
  amplitude and raised by the noise gain of the CTLE and receive FFE, so it
  grows from 0.27 codes rms on ch01 to 1.46 codes on ch12.

==========  =========  ===========  ==========  ==========  ===========
channel     loss (dB)  CTLE (dB)    reflection  noise rms   pulse taps
                                                (codes)
==========  =========  ===========  ==========  ==========  ===========
ch01        10.0       8            --          0.27        14
ch02        11.8       9            --          0.32        15
ch03        13.6       9            11 UI       0.36        18
ch04        15.5       10           --          0.42        18
ch05        17.3       11           --          0.50        19
ch06        19.1       13           14 UI       0.59        21
ch07        20.9       13           --          0.68        22
ch08        22.7       13           --          0.78        24
ch09        24.5       14           17 UI       0.92        27
ch10        26.4       15           --          1.07        26
ch11        28.2       16           --          1.25        27
ch12        30.0       17           20 UI       1.46        25
==========  =========  ===========  ==========  ==========  ===========

The files carry only the integer tables. The numbers above are in their
comment lines as well.

Second channel set
------------------

The twelve channels in ``dv/tests/cases/channels_b`` (chb01 to chb12) played
no part in the choice of the presets, the limits or the climb. They are used
for nothing but the convergence runs of ``make test-train``. They are built
as above from seed 2027, with these differences:

- The losses at Nyquist are 10 dB, 30 dB and ten values drawn uniformly in
  between, sorted.
- The share of the loss that grows with ``sqrt(f/fN)`` is drawn from 0.2 to
  0.4 per channel.
- A channel has a reflection with a chance of one in three, of 2% to 4% at
  10 to 20 UI.
- The crosstalk sampling phase is drawn from 0.2 to 0.6 UI and the aggressor
  offset from the whole PRBS15 period.
- The CTLE peaking is chosen by the rule of the first set, from 6 to 20 dB,
  over partner settings whose c(-2), c(-1) and c(+1) are multiples of 4.

=======  =========  =====  =========  ==========  ==========  =========  ==========
channel  loss (dB)  skin   CTLE (dB)  reflection  crosstalk   noise rms  pulse taps
                    share                         phase (UI)  (codes)
=======  =========  =====  =========  ==========  ==========  =========  ==========
chb01    10.0       0.20   8          --          0.23        0.27       12
chb02    10.2       0.38   8          2.1% 12 UI  0.52        0.28       15
chb03    11.7       0.32   8          4.0% 16 UI  0.45        0.31       18
chb04    11.8       0.24   8          2.4% 17 UI  0.55        0.30       19
chb05    16.0       0.23   10         --          0.31        0.43       17
chb06    17.7       0.32   10         2.9% 13 UI  0.54        0.51       22
chb07    19.0       0.33   11         --          0.21        0.57       22
chb08    20.0       0.38   13         3.6% 13 UI  0.40        0.64       25
chb09    21.2       0.27   14         2.2% 13 UI  0.24        0.70       21
chb10    22.4       0.29   13         --          0.49        0.76       23
chb11    24.1       0.24   14         2.3% 11 UI  0.25        0.87       23
chb12    30.0       0.22   15         --          0.43        1.38       27
=======  =========  =====  =========  ==========  ==========  =========  ==========

The draw leaves a gap between 24 and 30 dB, which we keep rather than
redraw.

Recovery preset
---------------

A model test sends training frames at the reset value of RECOVERY_PRESET
(c(-2) 2, c(-1) -12, c(0) 30, c(+1) -4) over every channel of both sets,
12,000 frames each with the noise and changing request and status fields.
It requires every decision MSB of the PAM2 marker and trailer to be right and
every PAM2 sample to stay at least 4 codes from the MSB slicer. The closest
sample is 12.0 codes away (chb03), and 13.9 codes on the first set (ch03).

Eye replay
----------

The replay takes a record and the row at which the first dwell's code is
sampled by the model (row ``s``). Dwell ``i`` then drives its code at row
``s + i·(settle + 2^(n-1+scale) + 8)``, the settle rows are skipped and the
next ``2^(n-1+scale)`` rows are counted. The error bits are recomputed from
the samples at the code the specified search would drive, so the replay does
not depend on the codes the block actually drove. A block that registers
``afe_err`` one cycle after the model and drives its code one cycle before the
model samples it is aligned when ``s`` is the row of its first dwell code.
Misalignment by a cycle or two moves the counted rows and changes a height by
far less than the ±2 codes allowed.

Statistical mode
----------------

For the grid and for tuning, the model computes a window from the sample
distribution instead of a record. The distribution of ISI, crosstalk and
noise comes from the product of their characteristic functions on a grid of
1/4 code. The class counts and hits of a dwell are their expected values, and
the binary search is the specified one.

The data follow the training frame. PRBS31 and aggressor symbols are taken as
independent and uniform over the four levels. The PAM2 marker and trailer
are a fixed pattern, that of a frame at rest with request hold and every
status not updated, so both fields are 0 and the CRC is fixed. Windows are
measured between handshakes, when the partner sends such frames. Each of the
1,344 frame positions whose own symbol or any symbol within reach of the
combined response is PAM2 is a context of its own. The fixed symbols in reach
shift its distribution and the PRBS31 symbols spread it. The remaining
positions share one context. The sample distribution of each decided level is
the mixture of the contexts in their true proportions, so the top and bottom
levels carry the PAM2 symbols and their own ISI.

- Against the bit-exact replay of training frames (noise seed 5) at the four
  presets, every eye height on the first set is within 2 codes. With every
  data symbol taken as uniform PAM4 the top eye at preset 0 was up to 4 codes
  high (ch08 and ch09).
- A mode that takes every data symbol as uniform PAM4 is kept for the choice
  of the CTLE peaking, the rule by which both channel sets were built, and
  its model test on uniform data.
- A status of minimum or maximum, held while a tap sits at a limit, changes
  the trailer. The model does not follow it.

Case files
----------

The generator writes every case file, and each begins with a comment that
names it. Every other line is one record of integers separated by spaces.

==============================  ==================================================
file                            record
==============================  ==================================================
``eye/chNN.txt``                one line per preset: preset, c(-2), c(-1), c(0),
                                c(+1), first dwell row ``s``, n, settle, scale,
                                lane-group mask (decimal), upper and lower edge of
                                eyes 0 to 2, heights of eyes 0 to 2, minimum,
                                worst eye, closed-eye figure
``climb/grid.txt``              per channel: name, minimum height and closed-eye
                                figure of the grid optimum, c(-2), c(-1), c(0),
                                c(+1)
``climb/chNN_trajectory.txt``   the model's climb, one event a line (preset,
                                step, revert, window, accept) and a final result
                                line: best preset, offsets of c(-2), c(-1),
                                c(+1), minimum height, closed-eye figure,
                                windows, handshakes, reason
``climb/report.txt``            per channel: grid optimum, the climb's measured
                                and statistical final heights, best preset,
                                final setting, windows, handshakes, reason and
                                the pass mark against the targets
``climb/grid_b.txt``            as ``grid.txt``, for the second set
``climb/report_b.txt``          as ``report.txt``, for the second set
==============================  ==================================================

An eye case is a record of training frames sent from word 0 after the model
reset, with request and status fields 0, the preset held throughout and noise
seed 1. The trajectories follow the model's own timing, with a window at row
2,000 and 108 rows for each handshake, so they show the decisions of the
climb rather than the cycles of the block.

The grid optimum is the best statistical metric over every legal
(c(-2), c(-1), c(+1)) within the tap limits and SUM_MAX, at the c(0) of each
preset. The climb in the report measures bit-exact windows, and its pass mark
takes the statistical height of its final setting against the optimum, so
that the luck of one window does not decide it.

Running the model
-----------------

- ``python3 -m dv.model.gen_cases`` regenerates every case file in about
  ten minutes on four cores, most of it in the choice of the second set's
  CTLE peaking. It reads the presets and limits from the field include, so a
  change there needs a regeneration.
- ``python3 -m dv.model.gen_noise_table`` regenerates the noise table.
- ``python3 -m pytest dv/model`` runs the model's own tests, including the
  bit-exact comparison of the SystemVerilog model with the Python front end.
  That test compiles ``blt_afe_selftest`` with Verilator unless ``BLT_SIM``
  holds a simulator command template with the fields ``{files}``, ``{top}``,
  ``{plusargs}`` and ``{workdir}``.
