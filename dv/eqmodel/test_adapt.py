import numpy as np
import pytest

from . import adapt, model
from .adapt import ADDR, H1, LEVEL

# Every word of these records has the same sample x = 20 on all 16 lanes, the reset set and h1 = 0, so
# y = (256 * 20 + 64) >>> 7 = 40, z = 160 in quarter LSBs, P = 0, every decision is level index 2 (a = +1)
# and every error is 160 - 128 = +32. The error sign is therefore +1, so with one sampled lane a word the
# update sums are +1 for L and h1 and -20 for the taps, except c(+1), whose residual is 8 * 20 - 128 = 32
# and whose sum is -32. At MU 0 an update moves L and h1 by one LSB and the taps by 20/4 and 32/4 LSBs.
# Words up to 12 use the reset set, so the updates at edges 12 to 23 (words 1 to 12) all have these sums. The adaptation enable is written at edge 0, so word 1 is the first adaptation
# word and its update edge is 12.

LANES = 16
POST = 5
TAPS = [c for c in range(POST + 3) if c != model.PRE]


def run(words=40, sample=20, writes=None, reads=(), freeze=(), valid=None, gear=(0, 8, 2048), u_log2=0,
        set0=None):
    writes = dict(writes or {})
    writes.setdefault(0, (ADDR["ADAPT_CTRL"], adapt.ctrl_word(1, u_log2)))
    if gear is not None:
        writes.setdefault(1, (ADDR["ADAPT_GEAR"], adapt.gear_word(*gear)))
    adc = np.full((words, LANES), sample, dtype=np.int64)
    valid = np.ones(words, dtype=bool) if valid is None else np.asarray(valid)
    set0 = adapt.set_to_coefs(model.reset_taps(POST), 128, 0) if set0 is None else set0
    stim = adapt.Stimulus(LANES, POST, 0, adc, valid, set0, 0, writes, list(reads), list(freeze))
    engine = adapt.Engine(stim)
    result = engine.run()
    return engine, result, {(edge, addr): data for edge, addr, data in result.reads}


def used(engine, word, index):
    return int(engine.used[word][index])


def test_one_update_moves_every_adapted_coefficient_one_step():
    engine, _, _ = run()
    assert used(engine, 12, LEVEL) == 128 and used(engine, 12, H1) == 0
    assert used(engine, 13, LEVEL) == 129 and used(engine, 13, H1) == 1
    assert [used(engine, 13, c) for c in TAPS] == [-8 if c == 3 else -5 for c in TAPS]
    assert used(engine, 13, model.PRE) == 256
    # words 1 to 12 give the same sums
    assert [used(engine, 13 + i, LEVEL) for i in range(12)] == list(range(129, 141))
    assert [used(engine, 13 + i, 4) for i in range(4)] == [-5, -10, -15, -20]


def test_mu_scales_the_step():
    engine, _, _ = run(gear=(4, 8, 2048))
    # 1/16 LSB an update: L reaches 129 after 16 updates, at edge 27, so word 28 is the first with 129
    assert used(engine, 27, LEVEL) == 128
    assert used(engine, 28, LEVEL) == 129
    # taps move 20/64 LSB an update: a negative fraction floors to -1 at once, and the fourth update, at
    # edge 15, passes -1
    assert [used(engine, w, 4) for w in (12, 13, 15, 16)] == [0, -1, -1, -2]


def test_register_read_returns_the_value_before_its_edge():
    reads = [(12, ADDR["LEVEL"]), (13, ADDR["LEVEL"]), (14, ADDR["H1"]), (15, ADDR["TAP0"] + 4 * 3)]
    _, _, got = run(reads=reads)
    assert got[(12, ADDR["LEVEL"])] == 128
    assert got[(13, ADDR["LEVEL"])] == 129
    assert got[(14, ADDR["H1"])] == 2
    assert got[(15, ADDR["TAP0"] + 12)] == 0xFFFFFFE8


def test_clamp_at_each_end_sets_flags_and_interrupt():
    writes = {
        2: (ADDR["LIMIT0"] + 4 * LEVEL, adapt.limit_word(0, 129, LEVEL)),
        3: (ADDR["LIMIT0"] + 4 * 4, adapt.limit_word(-9, 511)),
        4: (ADDR["IRQ_ENABLE"], adapt.IRQ_LIMIT),
        5: (ADDR["COMMIT"], 1),
    }
    reads = [(14, ADDR["LIMIT_FLAGS"]), (15, ADDR["LIMIT_FLAGS"]), (16, ADDR["IRQ_STATUS"])]
    engine, result, got = run(writes=writes, reads=reads)
    # L 129, then held at 129; c(+2) -5, then held at -9 (-10 clamped); both clamp first at 13
    assert [used(engine, w, LEVEL) for w in (13, 14, 15, 16)] == [129, 129, 129, 129]
    assert [used(engine, w, 4) for w in (13, 14, 15, 16)] == [-5, -9, -9, -9]
    assert used(engine, 15, 5) == -15 and used(engine, 16, 5) == -20
    assert got[(14, ADDR["LIMIT_FLAGS"])] == 0
    assert got[(15, ADDR["LIMIT_FLAGS"])] == (1 << LEVEL) | (1 << 4)
    assert got[(16, ADDR["IRQ_STATUS"])] == adapt.IRQ_LIMIT
    assert result.irq[14] == 0 and result.irq[15] == 1


def test_crossed_limits_give_the_lower_limit():
    writes = {2: (ADDR["LIMIT0"] + 4 * H1, adapt.limit_word(5, -5, H1)), 3: (ADDR["COMMIT"], 1)}
    engine, _, got = run(writes=writes, reads=[(4, ADDR["LIMIT_FLAGS"]), (5, ADDR["LIMIT_FLAGS"])])
    # the commit at edge 3 clamps h1 0 to -5 and then to 5, and flags it at edge 4
    assert used(engine, 3, H1) == 0 and used(engine, 4, H1) == 5 and used(engine, 20, H1) == 5
    assert got[(4, ADDR["LIMIT_FLAGS"])] == 0 and got[(5, ADDR["LIMIT_FLAGS"])] == 1 << H1


def test_limit_flags_clear_loses_to_a_clamp_at_its_edge():
    writes = {
        2: (ADDR["LIMIT0"] + 4 * H1, adapt.limit_word(5, -5, H1)),
        3: (ADDR["COMMIT"], 1),
        20: (ADDR["LIMIT_FLAGS"], 1 << H1),
        21: (ADDR["IRQ_STATUS"], adapt.IRQ_LIMIT),
    }
    _, _, got = run(writes=writes, reads=[(21, ADDR["LIMIT_FLAGS"]), (22, ADDR["IRQ_STATUS"])])
    assert got[(21, ADDR["LIMIT_FLAGS"])] == 1 << H1
    assert got[(22, ADDR["IRQ_STATUS"])] == adapt.IRQ_LIMIT


def test_u4_boundary_every_fourth_adaptation_word():
    engine, result, _ = run(u_log2=2)
    # counts 1, 2, 3 at edges 12 to 14, the boundary at 15 loads four steps at once
    assert [used(engine, w, LEVEL) for w in (13, 15, 16, 19, 20)] == [128, 128, 132, 132, 136]
    assert result.boundaries >= 2 and engine.boundary_edges[:2] == [15, 19]


def test_gear_switch_and_gear_write_restart():
    writes = {16: (ADDR["ADAPT_GEAR"], adapt.gear_word(0, 1, 2))}
    reads = [(13, ADDR["ADAPT_STATUS"]), (14, ADDR["ADAPT_STATUS"]), (17, ADDR["ADAPT_STATUS"])]
    engine, _, got = run(gear=(0, 1, 2), writes=writes, reads=reads)
    # Each update takes the gear seen one edge before it. The count reaches 2 at edge 13, so the updates
    # at 12 to 14 are full steps and those at 15 to 17 half steps. The write at 16 restarts the count,
    # which the updates at 18 and 19 see, and the update at 20 is slow again.
    assert [used(engine, w, LEVEL) for w in range(13, 22)] == [129, 130, 131, 131, 132, 132, 133, 134, 135]
    assert got[(13, ADDR["ADAPT_STATUS"])] & 2 == 0
    assert got[(14, ADDR["ADAPT_STATUS"])] & 2 == 2
    assert got[(17, ADDR["ADAPT_STATUS"])] & 2 == 0


@pytest.mark.parametrize("write_edge, levels", [(15, [132, 133, 133]), (14, [132, 132, 132])])
def test_gear_fields_are_taken_one_edge_before_the_update(write_edge, levels):
    # MU 0 until the write, MU 8 after it. The update of word 5 is at edge 16 and takes its step at edge 15,
    # so a write at 15 still gives it a full step, while a write at 14 already gives it 1/256.
    writes = {write_edge: (ADDR["ADAPT_GEAR"], adapt.gear_word(8, 8, 2048))}
    engine, _, _ = run(writes=writes)
    assert [used(engine, w, LEVEL) for w in (16, 17, 18)] == levels


@pytest.mark.parametrize("restart, level", [(False, 131), (True, 132)])
def test_fast_boundary_acts_from_the_second_update_after_it(restart, level):
    # U 2 and FAST_SETS 1: the boundary at edge 13 ends the fast gear, but the update at 14 takes the gear
    # seen at 13 and is still a full step (131). The update at 15 is a quarter step (131.25), and the
    # boundary there gives L 131 from word 16. A gear write at 13 restarts the count over that boundary, so
    # the update at 15 is a full step too and L is 132 from word 16.
    writes = {13: (ADDR["ADAPT_GEAR"], adapt.gear_word(0, 2, 1))} if restart else {}
    engine, _, _ = run(writes=writes, gear=(0, 2, 1), u_log2=1)
    assert engine.boundary_edges[:3] == [13, 15, 17]
    assert used(engine, 14, LEVEL) == 130
    assert used(engine, 16, LEVEL) == level


def test_commit_wins_over_an_update_of_the_same_coefficient():
    writes = {13: (ADDR["LEVEL"], 200), 14: (ADDR["COMMIT"], 1)}
    engine, _, _ = run(writes=writes)
    assert used(engine, 14, LEVEL) == 130
    assert used(engine, 15, LEVEL) == 200 and used(engine, 15, 3) == -24 and used(engine, 15, H1) == 3
    assert used(engine, 16, LEVEL) == 201


def test_commit_while_frozen_and_tap_written_twice():
    writes = {5: (ADDR["TAP0"], 7), 6: (ADDR["TAP0"], 9), 7: (ADDR["COMMIT"], 1)}
    engine, result, _ = run(writes=writes, freeze=[(0, 1)])
    assert result.updates == 0
    assert used(engine, 7, 0) == 0 and used(engine, 8, 0) == 9 and used(engine, 30, 0) == 9


def test_coefficient_reset_wins_over_commit_and_restarts_the_gear():
    writes = {13: (ADDR["LEVEL"], 200), 14: (ADDR["COMMIT"], 3)}
    engine, _, got = run(writes=writes, gear=(0, 1, 1), reads=[(15, ADDR["ADAPT_STATUS"])])
    assert used(engine, 15, LEVEL) == 128 and used(engine, 15, 3) == 0
    # the update at 15 takes the slow gear seen at 14 (128.5), and the one at 16 the fast gear after the
    # reset (129.5)
    assert used(engine, 16, LEVEL) == 128
    assert used(engine, 17, LEVEL) == 129
    assert got[(15, ADDR["ADAPT_STATUS"])] & 2 == 0


def test_freeze_and_invalid_words_are_not_adaptation_words():
    valid = np.ones(40, dtype=bool)
    valid[3] = False
    engine, result, _ = run(freeze=[(2, 1), (3, 0)], valid=valid)
    # words 2 (frozen) and 3 (invalid) give no update
    assert [used(engine, w, LEVEL) for w in (13, 14, 15, 16)] == [129, 129, 129, 130]
    assert result.updates == 39 - 2


def test_windows_with_period_above_window():
    # W 1, P 2: words 0 and 1 of every 4. Word 0 has x 20 (e = 32), word 1 x 10 (y 20, z 80, e = -48).
    adc_words = 20
    writes = {0: (ADDR["MON_CTRL"], adapt.mon_word(1, 1, 2)), 1: (ADDR["MSE_THR"], 3327),
              2: (ADDR["IRQ_ENABLE"], adapt.IRQ_MSE)}
    reads = [(13, ADDR["MSE"]), (14, ADDR["MSE"]), (14 + 1, ADDR["MON_STATUS"]), (18, ADDR["MON_STATUS"])]
    stim = adapt.Stimulus(LANES, POST, 0, np.full((adc_words, LANES), 20, dtype=np.int64),
                          np.ones(adc_words, dtype=bool), adapt.set_to_coefs(model.reset_taps(POST), 128, 0), 0,
                          writes, reads, [])
    stim.adc[1::4] = 10
    result = adapt.Engine(stim).run()
    got = {(e, a): d for e, a, d in result.reads}
    assert got[(13, ADDR["MSE"])] == 0
    assert got[(14, ADDR["MSE"])] == 1024 + 2304
    assert got[(15, ADDR["MON_STATUS"])] == 1 and got[(18, ADDR["MON_STATUS"])] == 2
    assert [w[0] for w in result.windows[:3]] == [1, 5, 9]
    # 3328 > 3327: IRQ_STATUS.MSE at edge 14, irq after edge 15
    assert result.irq[14] == 0 and result.irq[15] == 1


def test_monitor_enable_falling_inside_a_window():
    writes = {0: (ADDR["MON_CTRL"], adapt.mon_word(1, 2, 2)), 11: (ADDR["MON_CTRL"], adapt.mon_word(0, 2, 2)),
              13: (ADDR["MON_CTRL"], adapt.mon_word(1, 2, 2))}
    _, result, got = run(writes=writes, gear=None, reads=[(19, ADDR["MON_STATUS"]), (20, ADDR["MON_STATUS"])])
    # words 0 and 1 are lost, word 2 sees EN 0 at edge 12, words 4 to 7 make the first window
    assert [w[0] for w in result.windows[:2]] == [7, 11]
    assert got[(19, ADDR["MON_STATUS"])] == 0 and got[(20, ADDR["MON_STATUS"])] == 1


def test_error_saturates_at_1023_before_the_square():
    writes = {0: (ADDR["MON_CTRL"], adapt.mon_word(1, 0, 0))}
    words = np.full((4, LANES), -64, dtype=np.int64)
    # main tap alone: y = (511 * -64 + 64) >>> 7 = -255, and with L = 0 the error is z = 4y itself
    set0 = adapt.set_to_coefs([0, 0, 511, 0, 0, 0, 0, 0], 0, 0)
    stim = adapt.Stimulus(LANES, POST, 0, words, np.ones(4, dtype=bool), set0, 0, writes, [], [])
    assert adapt.Engine(stim).run().windows[0][1] == 1020 * 1020
    # c(-1) as well: the sum saturates y at -256, z is -1024 and |e| saturates at 1023
    stim.set0 = adapt.set_to_coefs([0, 511, 511, 0, 0, 0, 0, 0], 0, 0)
    assert adapt.Engine(stim).run().windows[0][1] == 1023 * 1023


def test_settle_count_restarts_on_a_move_of_two():
    writes = {2: (ADDR["SETTLE_CTRL"], 1), 3: (ADDR["IRQ_ENABLE"], adapt.IRQ_SETTLED),
              4: (ADDR["ADAPT_MASK"], sum(1 << c for c in TAPS))}
    reads = [(14, ADDR["ADAPT_STATUS"]), (15, ADDR["ADAPT_STATUS"]), (16, ADDR["ADAPT_STATUS"])]
    _, result, got = run(writes=writes, reads=reads)
    # taps held; L 129 at edge 12 is within 1 of 128 (count 1, flag at 13), 130 at 13 is not (restart at 14)
    assert got[(14, ADDR["ADAPT_STATUS"])] & 4 == 4
    assert got[(15, ADDR["ADAPT_STATUS"])] & 4 == 0
    assert got[(16, ADDR["ADAPT_STATUS"])] & 4 == 4
    # the first rise sets IRQ_STATUS.SETTLED at edge 14, so irq is high after edge 15
    assert result.irq[14] == 0 and result.irq[15] == 1


def test_settle_with_still_coefficients_and_commit_restart():
    writes = {2: (ADDR["SETTLE_CTRL"], 3), 18: (ADDR["LEVEL"], 128), 20: (ADDR["COMMIT"], 1)}
    reads = [(15, ADDR["ADAPT_STATUS"]), (16, ADDR["ADAPT_STATUS"]), (21, ADDR["ADAPT_STATUS"]),
             (22, ADDR["ADAPT_STATUS"]), (24, ADDR["ADAPT_STATUS"]), (25, ADDR["ADAPT_STATUS"])]
    # MU 15 moves L by 1/32768 LSB and the taps by at most 32/2^17, so no coefficient moves by more than 1
    _, _, got = run(writes=writes, reads=reads, gear=(15, 15, 2048))
    status = {e: d & 4 for (e, _), d in got.items()}
    # counts 1, 2, 3 at edges 13, 14, 15; the commit at 20 restarts at 21; counts 1, 2, 3 at 22, 23, 24
    assert status == {15: 0, 16: 4, 21: 4, 22: 0, 24: 0, 25: 4}


def test_commit_with_nothing_written_changes_nothing():
    writes = {2: (ADDR["SETTLE_CTRL"], 3), 8: (ADDR["LEVEL"], 160), 10: (ADDR["COMMIT"], 1),
              20: (ADDR["COMMIT"], 1)}
    reads = [(16, ADDR["ADAPT_STATUS"]), (17, ADDR["ADAPT_STATUS"]), (21, ADDR["ADAPT_STATUS"]),
             (22, ADDR["ADAPT_STATUS"]), (30, ADDR["ADAPT_STATUS"])]
    engine, _, got = run(writes=writes, reads=reads, gear=(15, 15, 2048))
    status = {e: d & 4 for (e, _), d in got.items()}
    # the commit at 10 restarts the settle count at 11, the boundaries at 12 to 14 count 1 to 3 at 13 to 15;
    # the commit at 20 has nothing to load, so the flag stays set
    assert status == {16: 4, 17: 4, 21: 4, 22: 4, 30: 4}
    assert used(engine, 10, LEVEL) == 128 and all(used(engine, w, LEVEL) == 160 for w in range(11, 30))


@pytest.mark.parametrize("before, written, first_set", [(0xFFFFFFFF, 0, 14), (0, 0xFFFFFFFF, 13)])
def test_mse_threshold_is_taken_at_the_load_edge(before, written, first_set):
    # W 0: every valid word is a window of one sample with e = 32, so MSE is 1024. The window of word 0 loads at
    # edge 12 and compares with the threshold seen there, which a write at edge 12 does not change yet.
    words = 30
    writes = {0: (ADDR["MON_CTRL"], adapt.mon_word(1, 0, 0)), 2: (ADDR["MSE_THR"], before),
              4: (ADDR["IRQ_ENABLE"], adapt.IRQ_MSE), 12: (ADDR["MSE_THR"], written)}
    reads = [(first_set, ADDR["IRQ_STATUS"]), (first_set + 2, ADDR["IRQ_STATUS"])]
    stim = adapt.Stimulus(LANES, POST, 0, np.full((words, LANES), 20, dtype=np.int64), np.ones(words, dtype=bool),
                          adapt.set_to_coefs(model.reset_taps(POST), 128, 0), 0, writes, reads, [])
    result = adapt.Engine(stim).run()
    got = {(e, a): d for e, a, d in result.reads}
    assert result.windows[0][:3] == (0, 1024, 12)
    assert got[(first_set, ADDR["IRQ_STATUS"])] == 0
    assert got[(first_set + 2, ADDR["IRQ_STATUS"])] == adapt.IRQ_MSE
    assert result.irq.index(1) == first_set + 1


def test_irq_is_registered_after_enable():
    writes = {2: (ADDR["LIMIT0"] + 4 * H1, adapt.limit_word(5, -5, H1)), 3: (ADDR["COMMIT"], 1),
              30: (ADDR["IRQ_ENABLE"], adapt.IRQ_LIMIT), 40: (ADDR["IRQ_ENABLE"], 0)}
    _, result, _ = run(writes=writes)
    # the enable written at edge 30 is held after 30, so irq rises after edge 31 and falls after edge 41
    assert result.irq[30] == 0 and result.irq[31] == 1 and result.irq[40] == 1 and result.irq[41] == 0


def test_mlsd_words_of_switches():
    carried = adapt.mlsd_words(0, [(101, 1), (251, 0)], 300)
    assert np.flatnonzero(carried)[[0, -1]].tolist() == [106, 208]
    assert not adapt.mlsd_words(0, [(301, 1), (348, 0)], 400).any()


def test_shared_constants_follow_the_include_files():
    assert (adapt.MU_FAST_RESET, adapt.MU_SLOW_RESET, adapt.FAST_SETS_RESET) == (6, 10, 6144)
    assert adapt.TAP_SHIFT == 2
    assert (adapt.FRAC, adapt.LAT_UPDATE, adapt.LAT_MSE, adapt.LAT_DISAGREE) == (20, 11, 12, 44)
    assert (model.TAP_ONE, model.RESET_LEVEL, model.Y_SHIFT, adapt.ERR_SAT) == (256, 128, 7, 1023)
    assert [adapt.limit_reset(c) for c in (0, LEVEL, H1)] == [0x01FF0200, 0x03FF0000, 0x007F0080]
    assert [adapt.limit_pair(c, adapt.limit_reset(c)) for c in (0, LEVEL, H1)] == [(-512, 511), (0, 1023), (-128, 127)]
    assert (ADDR["LIMIT0"], ADDR["MON_STATUS"]) == (0x0C0, 0x08C)


@pytest.mark.parametrize("name", ["adapt_commit", "adapt_limits", "adapt_h1_limit", "adapt_gap_lane0",
                                  "adapt_masked_limit"])
def test_scenario_lines_follow_the_format(name):
    from . import adapt_cases, channels, gen_cases
    case = adapt_cases.specs(channels.read(), gen_cases.channel_words, 3)[name]()
    lines = case.header()
    keys = {line.split()[0] for line in lines if not line.startswith("#")}
    assert {"adapt", "mode", "set", "apb", "eset", "irq"} <= keys
    edges = [int(line.split()[1]) for line in lines if line.startswith("apb ")]
    assert edges == sorted(edges) and min(edges) >= 0
    assert all(second - first >= 2 for first, second in zip(edges, edges[1:]))
    eset = [line.split() for line in lines if line.startswith("eset ")]
    assert eset[0][1] == "0" and all(len(e) == 2 + case.post + 3 + 2 for e in eset)


def test_access_placement_keeps_two_edges_between_accesses():
    from .adapt_cases import Access
    access = Access()
    assert [access.write(10, "MODE", 0), access.read(11, "MODE"), access.read(9, "STATUS")] == [10, 12, 14]
    assert access.commit_set(20, adapt.reset_coefs(), POST) == 40


def test_case_writer_refuses_accesses_one_edge_apart():
    from .adapt_cases import Access, AdaptCase, reset_set
    access = Access()
    access.write(0, "ADAPT_CTRL", adapt.ctrl_word(1, 0))
    access.writes[1] = (ADDR["MON_CTRL"], adapt.mon_word(1, 2, 2))
    words = 20
    adc = np.full((words, LANES), 20, dtype=np.int64)
    case = AdaptCase("close", LANES, POST, 0, reset_set(POST), adc, np.ones(words, dtype=bool),
                     np.full((words, LANES), 2, dtype=np.int64), 0, access)
    with pytest.raises(AssertionError, match="edges 0 and 1"):
        case.header()


@pytest.mark.parametrize("phase", [0, 1, 14, 15])
def test_regressors_take_the_neighbouring_words(phase):
    # distinct samples on every lane of words 4 to 6, so each tap's sum names the sample it used
    adc = np.zeros((8, LANES), dtype=np.int64)
    adc[4:7] = (np.arange(3 * LANES).reshape(3, LANES) % 61) - 30
    stim = adapt.Stimulus(LANES, POST, 0, adc, np.ones(8, dtype=bool), adapt.reset_coefs(), 0, {}, [], [])
    engine = adapt.Engine(stim)
    info, _ = engine.sampled(5, phase, adapt.reset_coefs(), 0)
    flat = adc.reshape(-1)
    k = 5 * LANES + phase
    se = info["counts"][LEVEL] // int(model.AMPLITUDE[info["dec"][0]])
    before = info["counts"][H1] * se
    assert se in (-1, 1) and before in (-3, -1, 1, 3)
    for j in range(-model.PRE, POST + 1):
        if j != 0:
            regressor = 8 * flat[k - 1] - model.RESET_LEVEL * before if j == 1 else flat[k - j]
            assert info["counts"][j + model.PRE] == -se * regressor, j


def limit_run(writes, reads):
    """A run with the adaptation disabled, so that only commits move the set."""
    return run(writes={0: (ADDR["ADAPT_CTRL"], adapt.ctrl_word(0, 0)), **writes}, reads=reads)


def test_limit_write_below_the_live_value_waits_for_the_commit():
    # L at 160 from a commit at edge 6; an upper limit of 140 written at edge 20 reads back only after the
    # commit at edge 30, which clamps L to 140 and flags it at edge 31
    writes = {4: (ADDR["LEVEL"], 160), 6: (ADDR["COMMIT"], 1), 8: (ADDR["IRQ_ENABLE"], adapt.IRQ_LIMIT),
              20: (ADDR["LIMIT0"] + 4 * LEVEL, adapt.limit_word(0, 140, LEVEL)), 30: (ADDR["COMMIT"], 1)}
    reads = [(22, ADDR["LIMIT0"] + 4 * LEVEL), (30, ADDR["LIMIT0"] + 4 * LEVEL), (31, ADDR["LIMIT_FLAGS"]),
             (32, ADDR["LIMIT_FLAGS"]), (33, ADDR["LIMIT0"] + 4 * LEVEL), (34, ADDR["LEVEL"])]
    engine, result, got = limit_run(writes, reads)
    assert all(used(engine, w, LEVEL) == 160 for w in range(7, 31))
    assert all(used(engine, w, LEVEL) == 140 for w in range(31, 40))
    assert got[(22, ADDR["LIMIT0"] + 4 * LEVEL)] == adapt.limit_reset(LEVEL)
    assert got[(30, ADDR["LIMIT0"] + 4 * LEVEL)] == adapt.limit_reset(LEVEL)
    assert got[(33, ADDR["LIMIT0"] + 4 * LEVEL)] == adapt.limit_word(0, 140, LEVEL)
    assert got[(31, ADDR["LIMIT_FLAGS"])] == 0 and got[(32, ADDR["LIMIT_FLAGS"])] == 1 << LEVEL
    assert got[(34, ADDR["LEVEL"])] == 140
    assert result.irq[31] == 0 and result.irq[32] == 1
    # the integrator restarts at 140 with a zero fraction
    assert engine.integ[LEVEL] >> adapt.FRAC == 140


def test_limit_write_alone_is_something_to_commit():
    writes = {20: (ADDR["LIMIT0"] + 4 * 3, adapt.limit_word(4, 9)), 30: (ADDR["COMMIT"], 1)}
    engine, _, got = limit_run(writes, [(32, ADDR["LIMIT_FLAGS"])])
    assert used(engine, 30, 3) == 0 and used(engine, 31, 3) == 4
    assert got[(32, ADDR["LIMIT_FLAGS"])] == 1 << 3


def test_commit_beyond_a_limit_is_clamped_and_flagged():
    # c(-1) committed at 300 against an upper limit of 200, h1 at -100 against its reset limits (in range),
    # the main tap at 400 (not adapted, never clamped)
    writes = {2: (ADDR["LIMIT0"] + 4 * 1, adapt.limit_word(-200, 200)), 4: (ADDR["COMMIT"], 1),
              10: (ADDR["TAP0"] + 4 * 1, 300), 12: (ADDR["H1"], -100 & 0xFF), 14: (ADDR["TAP0"] + 4 * 2, 400),
              16: (ADDR["COMMIT"], 1)}
    reads = [(18, ADDR["LIMIT_FLAGS"]), (18 + 2, ADDR["TAP0"] + 4)]
    engine, _, got = limit_run(writes, reads)
    assert used(engine, 17, 1) == 200 and used(engine, 17, H1) == -100 and used(engine, 17, model.PRE) == 400
    assert got[(18, ADDR["LIMIT_FLAGS"])] == 1 << 1
    assert got[(20, ADDR["TAP0"] + 4)] == 200


def test_coefficient_reset_loads_written_limits_and_clamps():
    writes = {10: (ADDR["LIMIT0"] + 4 * LEVEL, adapt.limit_word(150, 300, LEVEL)), 12: (ADDR["COMMIT"], 2)}
    engine, _, got = limit_run(writes, [(14, ADDR["LIMIT_FLAGS"])])
    # the reset value 128 lies below the new lower limit
    assert used(engine, 13, LEVEL) == 150
    assert got[(14, ADDR["LIMIT_FLAGS"])] == 1 << LEVEL


def test_commit_clamps_a_boundary_value_of_the_same_edge():
    # U 1: the update at edge 16 is a boundary and L is 133 from it; a commit of a lower upper limit of
    # 131 at 16 clamps that value
    writes = {10: (ADDR["LIMIT0"] + 4 * LEVEL, adapt.limit_word(0, 131, LEVEL)), 16: (ADDR["COMMIT"], 1)}
    engine, _, got = run(writes=writes, reads=[(18, ADDR["LIMIT_FLAGS"])])
    assert used(engine, 16, LEVEL) == 132 and used(engine, 17, LEVEL) == 131
    assert got[(18, ADDR["LIMIT_FLAGS"])] & (1 << LEVEL)


def test_c_plus1_regresses_on_x_while_h1_is_masked():
    # h1 masked from edge 13 (written at 12): the update at 12 takes the residual sum -32 (8 LSBs at MU 0),
    # the update at 13 the sum on x(k-1), -20 (5 LSBs); h1 itself stays at 1
    engine, _, _ = run(writes={12: (ADDR["ADAPT_MASK"], 1 << H1)})
    assert [used(engine, w, 3) for w in (13, 14, 15)] == [-8, -13, -18]
    assert [used(engine, w, H1) for w in (13, 14, 15)] == [1, 1, 1]
    assert [used(engine, w, 4) for w in (13, 14, 15)] == [-5, -10, -15]


def test_c_plus1_regresses_on_x_while_h1_sits_at_its_upper_limit():
    # h1 limited to [-128, 2] from edge 4: h1 is 1 after edge 12 and 2 after edge 13, so the updates at 12 and
    # 13 take the residual sum (8 LSBs each) and those from 14 on the sum on x(k-1) (5 LSBs)
    writes = {2: (ADDR["LIMIT0"] + 4 * H1, adapt.limit_word(-128, 2, H1)), 4: (ADDR["COMMIT"], 1)}
    engine, _, _ = run(writes=writes)
    assert [used(engine, w, H1) for w in (13, 14, 15, 16)] == [1, 2, 2, 2]
    assert [used(engine, w, 3) for w in (13, 14, 15, 16)] == [-8, -16, -21, -26]


def test_c_plus1_regresses_on_x_while_h1_sits_at_its_lower_limit():
    # h1 limited to [0, 127]: at edge 12 it stands at its lower limit, although its update points inside, so that
    # update takes the sum on x(k-1); from 13 on h1 is above the limit and c(+1) takes the residual again
    writes = {2: (ADDR["LIMIT0"] + 4 * H1, adapt.limit_word(0, 127, H1)), 4: (ADDR["COMMIT"], 1)}
    engine, _, _ = run(writes=writes)
    assert [used(engine, w, H1) for w in (13, 14, 15)] == [1, 2, 3]
    assert [used(engine, w, 3) for w in (13, 14, 15)] == [-5, -13, -21]


def test_limit_committed_at_the_update_edge_selects_from_the_next_update():
    # a commit at edge 13 of h1 limits [-128, 1]: the update at 13 still sees the reset limits and h1 at 1, so it
    # takes the residual; the commit clamps h1 from 2 to 1, and the update at 14 sees h1 at its new upper limit
    writes = {10: (ADDR["LIMIT0"] + 4 * H1, adapt.limit_word(-128, 1, H1)), 13: (ADDR["COMMIT"], 1)}
    engine, _, _ = run(writes=writes)
    assert [used(engine, w, H1) for w in (13, 14, 15)] == [1, 1, 1]
    assert [used(engine, w, 3) for w in (13, 14, 15)] == [-8, -16, -21]


def test_lane_0_after_a_gap_leaves_the_c_plus1_and_h1_sums():
    # words 0 to 15 valid, 16 invalid, so word 17 has phase 0 and its sampled lane 0 follows a zero x(k-1)
    # with the held decision +1; its update at edge 28 moves neither c(+1) nor h1, and the taps after c(+1)
    # see zeros too, while L and the pre-cursor taps take their usual sums
    valid = np.ones(40, dtype=bool)
    valid[16] = False
    engine, _, _ = run(valid=valid)
    counts = engine.info[17]["counts"]
    se = counts[LEVEL]
    assert se in (-1, 1) and engine.info[17]["held"] == 0
    assert [counts[c] for c in (3, 4, 5, 6, 7, H1)] == [0] * 6
    assert counts[0] == counts[1] == -20 * se
    for c in (3, 4, 5, 6, 7, H1):
        assert used(engine, 29, c) == used(engine, 28, c), c
    # word 18 is no such word: its update at 29 moves c(+1) and h1 again
    assert engine.info[18]["counts"][H1] != 0 and used(engine, 30, H1) != used(engine, 29, H1)


def test_h1_limit_case_holds_h1_at_both_limits_and_tells_the_rules_apart():
    from . import adapt_cases
    case = adapt_cases.h1_limit_case()
    engine = case.expected()[0]
    h1 = engine.used[:adapt_cases.H1_LIMIT_WORDS, H1]
    assert np.count_nonzero(h1[:250] == adapt_cases.PULSE_H1_UPPER) >= 50
    assert np.count_nonzero(h1[460:] == adapt_cases.H1_LIMIT_LOWER) >= 200
    assert not any(data >> H1 & 1 for addr, data in case.access.writes.values() if addr == ADDR["ADAPT_MASK"])
    for rule in ("mask", "pointing"):
        other = adapt.Engine(case.stimulus())
        other.h1_held_rule = rule
        other.run()
        assert not np.array_equal(other.used[:, 3], engine.used[:, 3]), rule


def test_gap_lane0_case_puts_lane_0_after_reset_and_gaps():
    from . import adapt_cases
    valid = adapt_cases.gap_lane0_valid()
    before = np.concatenate([[0], np.cumsum(valid)[:-1]])
    firsts = [n for n in range(len(valid)) if valid[n] and (n == 0 or not valid[n - 1])]
    assert firsts[0] == adapt_cases.GAP_LANE0_FIRST
    assert sum(before[n] % adapt.STRIDE == 0 for n in firsts) >= 6
    assert sum(before[n] % adapt.STRIDE != 0 for n in firsts) >= 2


def test_commit_clamps_an_integrator_ahead_of_its_value():
    # U 4: the update at 12 moves the integrator of c(-2) to -5 while its value stays 0; c(-2) is masked from 13.
    # Limits [0, 0] committed at 14 leave the value 0 alone but clamp the integrator to 0, flagged at 15, so the
    # masked boundary at 15 loads 0.
    writes = {8: (ADDR["LIMIT0"], adapt.limit_word(0, 0)), 12: (ADDR["ADAPT_MASK"], 1), 14: (ADDR["COMMIT"], 1)}
    reads = [(15, ADDR["LIMIT_FLAGS"]), (17, ADDR["LIMIT_FLAGS"])]
    engine, _, got = run(writes=writes, u_log2=2, reads=reads)
    assert 15 in engine.boundary_edges and 12 not in engine.boundary_edges
    assert [used(engine, w, 0) for w in (15, 16, 20)] == [0, 0, 0]
    assert got[(15, ADDR["LIMIT_FLAGS"])] == 0 and got[(17, ADDR["LIMIT_FLAGS"])] == 1
    assert engine.integ[0] == 0


def test_commit_clamps_integrators_to_crossed_limits():
    # the same with limits [3, -3] on c(-2) and h1 both crossed: the lower limit wins for the value (h1 at 1 after
    # the update at 12 is committed at 14 with 3, c(-2) at 0 too) and the integrators restart there
    writes = {6: (ADDR["LIMIT0"], adapt.limit_word(3, -3)), 8: (ADDR["LIMIT0"] + 4 * H1, adapt.limit_word(3, -3, H1)),
              12: (ADDR["ADAPT_MASK"], 1 | 1 << H1), 14: (ADDR["COMMIT"], 1)}
    engine, _, _ = run(writes=writes, u_log2=2)
    assert [used(engine, w, 0) for w in (15, 16, 20)] == [3, 3, 3]
    assert engine.integ[0] == 3 << adapt.FRAC and engine.integ[H1] == 3 << adapt.FRAC


def test_masked_limit_case_clamps_integrators_at_its_commits():
    from . import adapt_cases
    case = adapt_cases.masked_limit_case()
    engine, _, _, _, reads = case.expected()
    flags = [data for _, addr, data in reads if addr == ADDR["LIMIT_FLAGS"]]
    assert flags[:2] == [1, 2]
    limits = [adapt.limit_pair(c, engine.limits[c])[1] for c in (0, 1)]
    assert all(engine.used[w][c] <= limits[c] for c in (0, 1) for w in range(150, adapt_cases.MASKED_LIMIT_WORDS))
    assert engine.used[adapt_cases.MASKED_LIMIT_WORDS - 1][1] == limits[1]
