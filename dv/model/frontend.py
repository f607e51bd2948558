import re
from pathlib import Path

import numpy as np

from .channel import DAC_STEP, LANES

GAMMA = np.uint64(0x9E3779B97F4A7C15)
MIX1 = np.uint64(0xBF58476D1CE4E5B9)
MIX2 = np.uint64(0x94D049BB133111EB)
PRBS15_PERIOD = 32767
GRAY_TO_LEVEL = np.array([0, 1, 3, 2], dtype=np.int64)  # index msb * 2 + lsb
LEVEL_TO_GRAY = np.array([0, 1, 3, 2], dtype=np.int64)


def _prbs15():
    bits = np.ones(PRBS15_PERIOD + 15, dtype=np.int64)
    for n in range(15, len(bits)):
        bits[n] = bits[n - 15] ^ bits[n - 14]
    return bits[:PRBS15_PERIOD]


PRBS15 = _prbs15()


def _noise_table():
    # the SystemVerilog include is the one copy of the table
    text = (Path(__file__).resolve().parents[2] / "dv" / "tb" / "blt_noise_table.svh").read_text()
    values = {name: int(value) for name, value in re.findall(r"localparam int (NOISE_\w+) = (\d+);", text)}
    knots = np.array([int(v) for v in re.findall(r"-?\d+", text[text.index("'{"):])], dtype=np.int64)
    octaves, steps = values["NOISE_OCTAVES"], values["NOISE_STEPS"]
    assert len(knots) == octaves * (steps + 1)
    return octaves, steps, values["NOISE_FRACTION_BITS"], values["NOISE_SCALE_BITS"], knots


NOISE_OCTAVES, NOISE_STEPS, NOISE_FRACTION_BITS, NOISE_SCALE_BITS, NOISE_KNOTS = _noise_table()


def uniform64(seed, index):
    index = np.asarray(index, dtype=np.uint64)
    z = np.uint64(seed & 0xFFFFFFFFFFFFFFFF) + (index + np.uint64(1)) * GAMMA
    z = (z ^ (z >> np.uint64(30))) * MIX1
    z = (z ^ (z >> np.uint64(27))) * MIX2
    return z ^ (z >> np.uint64(31))


def gaussian(z):
    """Signed standard normal value of a 64-bit uniform, in 1/4096 of a standard deviation."""
    z = np.asarray(z, dtype=np.uint64)
    sign = (z >> np.uint64(63)).astype(bool)
    tail = z & np.uint64((1 << 63) - 1)
    octave = np.zeros(tail.shape, dtype=np.int64)
    for e in range(NOISE_OCTAVES):
        octave += (tail < np.uint64(1 << (62 - e))).astype(np.int64)
    capped = octave == NOISE_OCTAVES
    octave = np.minimum(octave, NOISE_OCTAVES - 1)
    field_bits = NOISE_FRACTION_BITS + NOISE_STEPS.bit_length() - 1
    shift = (62 - field_bits - octave).astype(np.uint64)
    field = ((tail >> shift) & np.uint64((1 << field_bits) - 1)).astype(np.int64)
    step = field >> NOISE_FRACTION_BITS
    fraction = field & ((1 << NOISE_FRACTION_BITS) - 1)
    base = octave * (NOISE_STEPS + 1) + step
    low, high = NOISE_KNOTS[base], NOISE_KNOTS[base + 1]
    value = (low * ((1 << NOISE_FRACTION_BITS) - fraction) + high * fraction) >> NOISE_FRACTION_BITS
    value = np.where(capped, NOISE_KNOTS[(NOISE_OCTAVES - 1) * (NOISE_STEPS + 1)], value)
    return np.where(sign, -value, value)


def noise(seed, index, noise_mul):
    g = gaussian(uniform64(seed, index))
    half = 1 << (NOISE_SCALE_BITS - 1)
    return (g * int(noise_mul) + half) >> NOISE_SCALE_BITS


def aggressor(index, offset):
    index = np.asarray(index, dtype=np.int64)
    msb = PRBS15[(2 * index + offset) % PRBS15_PERIOD]
    lsb = PRBS15[(2 * index + 1 + offset) % PRBS15_PERIOD]
    return 2 * GRAY_TO_LEVEL[2 * msb + lsb] - 3


def gray_words_to_levels(words):
    # words: sequence of 224-bit integers, lane 0 at bits [1:0]
    levels = np.zeros((len(words), LANES), dtype=np.int64)
    for w, word in enumerate(words):
        for lane in range(LANES):
            levels[w, lane] = GRAY_TO_LEVEL[(word >> (2 * lane)) & 3]
    return levels


def main_cursors(channel, coefs):
    coefs = np.asarray(coefs, dtype=np.int64)
    return (channel.tap(2) * coefs[:, 0] + channel.tap(1) * coefs[:, 1]
            + channel.tap(0) * coefs[:, 2] + channel.tap(-1) * coefs[:, 3])


def samples(channel, levels, coefs, seed, first_word=0):
    """Samples of words 0 to W-2 of the given levels (W, 112) and coefficients (W, 4) per word.

    The first given word is word first_word of the stream and silence is assumed before it, so a caller
    starting inside a stream passes three words of history and drops their samples."""
    levels = np.asarray(levels, dtype=np.int64)
    coefs = np.asarray(coefs, dtype=np.int64)
    words = levels.shape[0]
    count = words * LANES
    x = (2 * levels - 3).reshape(-1)
    c = np.repeat(coefs, LANES, axis=0)

    # FFE
    xp = np.concatenate([[0], x, [0, 0]])
    v = c[:, 0] * xp[3:count + 3] + c[:, 1] * xp[2:count + 2] + c[:, 2] * xp[1:count + 1] + c[:, 3] * xp[0:count]

    # CHANNEL
    pulse = np.array(channel.pulse, dtype=np.int64)
    y = np.convolve(v, pulse)[channel.pulse_pre:channel.pulse_pre + count]

    # CROSSTALK AND NOISE
    index = np.arange(count, dtype=np.int64) + first_word * LANES
    if channel.xtalk:
        a = aggressor(index, channel.xtalk_offset)
        y = y + np.convolve(a, np.array(channel.xtalk, dtype=np.int64))[:count]
    if channel.noise_mul:
        y = y + noise(seed, index, channel.noise_mul)
    return y.reshape(words, LANES)[:words - 1]


def slice_levels(y, g0):
    g0 = np.asarray(g0, dtype=np.int64).reshape(-1, 1)
    return (y > -2 * g0).astype(np.int64) + (y > 0) + (y > 2 * g0)


def record(channel, levels, coefs, dac, seed):
    """Rows as registered by the model, row k holding word k-1 and row 0 empty."""
    words = len(levels)
    y = samples(channel, levels, coefs, seed)
    g0 = main_cursors(channel, coefs)[:words - 1]
    rows_y = np.zeros((words, LANES), dtype=np.int64)
    rows_y[1:] = y
    rows_dec = np.zeros((words, LANES), dtype=np.int64)
    rows_dec[1:] = slice_levels(y, g0)
    dac = np.asarray(dac, dtype=np.int64).reshape(-1, 1)
    rows_err = (rows_y > dac * DAC_STEP).astype(np.int64)
    rows_err[0] = 0
    return {"samples": rows_y, "dec": rows_dec, "err": rows_err, "coef": np.asarray(coefs), "dac": dac.reshape(-1)}


# PARTNER TRAINING FRAMES

MARKER = 0xECC78A4A
FRAME_WORDS = 12
FRAME_SYMS = FRAME_WORDS * LANES


def _prbs31_state(start):
    """Bits start to start + 30 of the PRBS31 sequence, by powers of the GF(2) step matrix."""
    step = np.zeros((31, 31), dtype=np.int64)
    for i in range(30):
        step[i, i + 1] = 1
    step[30, 0] = 1
    step[30, 3] = 1
    state = np.ones(31, dtype=np.int64)
    power = step
    while start:
        if start & 1:
            state = power.dot(state) % 2
        power = power.dot(power) % 2
        start >>= 1
    return state.astype(np.uint8)


def prbs31_bits(count, start=0):
    bits = np.zeros(max(count, 31744 + 28672), dtype=np.uint8)
    bits[:31] = _prbs31_state(start)
    n = 31
    while n < 31744:
        step = min(28, 31744 - n)
        bits[n:n + step] = bits[n - 31:n - 31 + step] ^ bits[n - 28:n - 28 + step]
        n += step
    # (1 + x^28 + x^31)^1024 = 1 + x^28672 + x^31744 over GF(2)
    far, near = 31744, 28672
    while n < len(bits):
        step = min(near, len(bits) - n)
        bits[n:n + step] = bits[n - far:n - far + step] ^ bits[n - near:n - near + step]
        n += step
    return bits[:count]


def crc16(bits):
    crc = 0xFFFF
    for b in bits:
        top = ((crc >> 15) & 1) ^ b
        crc = (crc << 1) & 0xFFFF
        if top:
            crc ^= 0x1021
    return crc


def _field_bits(value):
    return [(value >> (15 - i)) & 1 for i in range(16)]


def training_levels(words, request=0, status=0, first_word=0):
    """Partner level indices (words, 112) of training frames started at word 0, from word first_word."""
    bits = prbs31_bits(224 * words, 224 * first_word).reshape(words, LANES, 2).astype(np.int64)
    levels = GRAY_TO_LEVEL[2 * bits[:, :, 0] + bits[:, :, 1]].reshape(-1)
    req, sts = _field_bits(request), _field_bits(status)
    crc = _field_bits(crc16(req + sts))
    pam2 = np.array([(MARKER >> (31 - i)) & 1 for i in range(32)] + [0] * 1264 + req + sts + crc)
    position = (np.arange(words * LANES) + first_word * LANES) % FRAME_SYMS
    frame_pam2 = (position < 32) | (position >= 1296)
    levels[frame_pam2] = 3 * pam2[position[frame_pam2]]
    return levels.reshape(words, LANES)


def constant_record(channel, coef, seed, first_row, rows, request=0, status=0):
    """Rows first_row onwards (first_row >= 1) of the record of training frames sent from word 0 at one setting.

    Three words of history are exact because no response reaches further back."""
    first_word = max(0, first_row - 4)
    words = first_row + rows - first_word
    levels = training_levels(words, request, status, first_word=first_word)
    coefs = np.tile(np.asarray(coef, dtype=np.int64), (words, 1))
    skip = first_row - 1 - first_word
    y = samples(channel, levels, coefs, seed, first_word=first_word)[skip:skip + rows]
    g0 = int(main_cursors(channel, [coef])[0])
    return {
        "row": np.arange(first_row, first_row + rows),
        "samples": y,
        "dec": slice_levels(y, np.full(len(y), g0)),
    }


def levels_to_words(levels):
    words = []
    for row in levels:
        word = 0
        for lane, level in enumerate(row):
            word |= int(LEVEL_TO_GRAY[level]) << (2 * lane)
        words.append(word)
    return words


# RECORD FILES

def read_record(path):
    """Record rows written by the front-end model: row, code, coefficients, decisions, error bits, samples."""
    with open(path) as f:
        lines = [fields for fields in (line.split() for line in f) if fields]
    count = len(lines)
    rows = np.array([int(fields[0]) for fields in lines], dtype=np.int64)
    dac = np.array([int(fields[1]) for fields in lines], dtype=np.int64)
    packed = np.array([int(fields[2], 16) for fields in lines], dtype=np.int64).reshape(count, 1)
    coefs = (packed >> (7 * np.arange(4, dtype=np.int64))) & 0x7F
    coefs = np.where(coefs >= 64, coefs - 128, coefs)

    # Hex words are MSB first: bytes reversed, bits unpacked LSB first give lane order.
    def lane_bits(column, width):
        digits = width // 4
        raw = b"".join(bytes.fromhex(fields[column].zfill(digits))[::-1] for fields in lines)
        return np.unpackbits(np.frombuffer(raw, dtype=np.uint8).reshape(count, digits // 2), axis=1,
                             bitorder="little").astype(np.int64)

    dec_bits = lane_bits(3, 2 * LANES)
    dec = dec_bits[:, 0::2] + 2 * dec_bits[:, 1::2]
    err = lane_bits(4, LANES)
    samples = np.array([fields[5:5 + LANES] for fields in lines], dtype=np.int64).reshape(count, LANES)
    return {
        "row": rows,
        "dac": dac,
        "coef": coefs,
        "dec": dec,
        "err": err,
        "samples": samples,
    }


def read_inputs(path):
    """Inputs sampled by the model at each edge: edge, gray word, packed coefficients, code."""
    words, coefs, dac = [], [], []
    with open(path) as f:
        for line in f:
            fields = line.split()
            if not fields:
                continue
            words.append(int(fields[1], 16))
            packed = int(fields[2], 16)
            coefs.append([_signed7(packed >> (7 * t)) for t in range(4)])
            dac.append(int(fields[3]))
    return gray_words_to_levels(words), np.array(coefs, dtype=np.int64), np.array(dac, dtype=np.int64)


def _signed7(value):
    value &= 0x7F
    return value - 128 if value & 0x40 else value
