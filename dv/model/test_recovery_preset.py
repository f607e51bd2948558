import numpy as np
import pytest

from . import channel, frontend, gen_cases
from .channel import DAC_STEP

RECOVERY_PRESET = (2, -12, 30, -4)      # reset value of RECOVERY_PRESET, c(-2) c(-1) c(0) c(+1)
FRAMES = 12000
CHUNK = 1000
MARGIN_CODES = 4                        # closest PAM2 sample to the MSB slicer


def all_channels():
    return [(which, index) for which in ("a", "b") for index in range(channel.CHANNELS)]


def pam2_samples(chan, coef, seed, first_frame, frames, request, status):
    """Samples of the PAM2 marker and trailer symbols of training frames sent from word 0 at one setting."""
    first_word = first_frame * frontend.FRAME_WORDS
    words = frames * frontend.FRAME_WORDS
    pulse = np.array(chan.pulse, dtype=np.int64)
    pad = len(pulse) + 4
    before = 1 if first_word > 0 else 0
    levels = frontend.training_levels(words + before + 1, request, status, first_word=first_word - before).reshape(-1)
    x = np.concatenate([np.zeros(pad, dtype=np.int64), 2 * levels - 3, np.zeros(pad, dtype=np.int64)])

    # partner FFE, silent before symbol 0
    cm2, cm1, c0, cp1 = coef
    v = np.zeros(len(x), dtype=np.int64)
    v[1:-2] = cm2 * x[3:] + cm1 * x[2:-1] + c0 * x[1:-2] + cp1 * x[:-3]
    if before == 0:
        v[:pad] = 0

    offset = pad + before * frontend.LANES
    position = np.arange(words * frontend.LANES) % frontend.FRAME_SYMS
    local = np.flatnonzero((position < 32) | (position >= 1296))
    y = np.zeros(len(local), dtype=np.int64)
    for i, value in enumerate(pulse):
        y += int(value) * v[offset + local - (i - chan.pulse_pre)]
    index = local + first_word * frontend.LANES
    for j, value in enumerate(chan.xtalk):
        y += int(value) * np.where(index - j >= 0, frontend.aggressor(index - j, chan.xtalk_offset), 0)
    if chan.noise_mul:
        y += frontend.noise(seed, index, chan.noise_mul)
    bits = levels[before * frontend.LANES + local] == 3
    return y, bits


def test_pam2_samples_match_record():
    chan = channel.read(gen_cases.channel_path("ch12"))
    y, bits = pam2_samples(chan, RECOVERY_PRESET, 5, 0, 3, 0x1234, 0xBEEF)
    levels = frontend.training_levels(3 * frontend.FRAME_WORDS + 1, 0x1234, 0xBEEF)
    coefs = np.tile(RECOVERY_PRESET, (len(levels), 1))
    full = frontend.samples(chan, levels, coefs, 5).reshape(-1)
    position = np.arange(len(full)) % frontend.FRAME_SYMS
    pam2 = (position < 32) | (position >= 1296)
    assert np.array_equal(full[pam2], y)
    assert np.array_equal(levels.reshape(-1)[:len(full)][pam2] == 3, bits)


@pytest.mark.parametrize("which,index", all_channels())
def test_recovery_preset_opens_pam2(which, index):
    chan = channel.read(gen_cases.channel_path(f"ch{'b' if which == 'b' else ''}{index + 1:02d}", which))
    rng = np.random.default_rng(index)
    errors = 0
    closest = None
    for first in range(0, FRAMES, CHUNK):
        request, status = (int(v) for v in rng.integers(0, 1 << 16, 2))
        y, bits = pam2_samples(chan, RECOVERY_PRESET, 7 + index, first, CHUNK, request, status)
        errors += int(np.count_nonzero((y > 0) != bits))
        nearest = int(np.abs(y).min())
        closest = nearest if closest is None else min(closest, nearest)
    assert errors == 0, f"{chan.name}: {errors} PAM2 bit errors at {RECOVERY_PRESET}"
    assert closest >= MARGIN_CODES * DAC_STEP, f"{chan.name}: closest PAM2 sample {closest / DAC_STEP:.2f} codes"
