from pathlib import Path

import pytest

from dv.model import handshake as hs

CASES = Path(__file__).resolve().parents[1] / "tests" / "cases" / "handshake"


def served(responder, *fields):
    statuses = None
    for field in fields:
        statuses = responder.good_frame(field)
    return statuses


def fresh(preset=None):
    responder = hs.Responder()
    responder.good_frame(0)
    if preset is not None:
        served(responder, hs.preset_field(preset), 0)
    return responder


def test_crc_of_zero_fields():
    assert hs.crc16(0, 0) == 0x84C0


def test_marker_autocorrelation():
    symbols = [1 if (hs.MARKER >> (31 - i)) & 1 else -1 for i in range(32)]
    peaks = [abs(sum(symbols[i] * symbols[i + shift] for i in range(32 - shift))) for shift in range(1, 32)]
    assert max(peaks) == 4


def test_first_frame_takes_no_edge():
    responder = hs.Responder()
    served(responder, hs.preset_field(1))
    assert not responder.valid
    served(responder, 0, hs.preset_field(1))
    assert responder.valid and responder.coefficients == hs.DEFAULT_PRESETS[1]


def test_steps_refused_before_preset():
    responder = fresh()
    statuses = served(responder, hs.tap_field(hs.TAP_CP1, hs.INC))
    assert statuses == [hs.NOT_UPDATED] * 4
    assert responder.read_coefficients() == [0, 0, 0, 0]


def test_preset_statuses_follow_the_bit():
    responder = fresh()
    assert served(responder, hs.preset_field(2)) == [hs.UPDATED] * 4
    assert served(responder, hs.preset_field(2)) == [hs.UPDATED] * 4
    assert served(responder, 0) == [hs.NOT_UPDATED] * 4
    assert responder.coefficients == hs.DEFAULT_PRESETS[2]


def test_preset_with_tap_requests_stores_them():
    responder = fresh()
    field = hs.preset_field(0) | hs.tap_field(hs.TAP_CM1, hs.INC)
    served(responder, field)
    statuses = served(responder, hs.tap_field(hs.TAP_CM1, hs.INC))
    assert responder.coefficients == hs.DEFAULT_PRESETS[0]
    assert statuses == [hs.NOT_UPDATED] * 4


def test_index_change_while_preset_bit_stays():
    responder = fresh(preset=0)
    served(responder, hs.preset_field(1), hs.preset_field(3))
    assert responder.coefficients == hs.DEFAULT_PRESETS[1]


def test_repeated_level_and_direct_change():
    responder = fresh(preset=0)
    inc = hs.tap_field(hs.TAP_CM1, hs.INC)
    dec = hs.tap_field(hs.TAP_CM1, hs.DEC)
    assert served(responder, inc)[hs.TAP_CM1] == hs.UPDATED
    assert served(responder, inc, inc)[hs.TAP_CM1] == hs.UPDATED
    assert served(responder, dec)[hs.TAP_CM1] == hs.UPDATED
    assert responder.coefficients[hs.TAP_CM1] == 1
    assert served(responder, 0)[hs.TAP_CM1] == hs.NOT_UPDATED
    served(responder, dec)
    assert responder.coefficients[hs.TAP_CM1] == 0


def test_reserved_code_is_hold():
    responder = fresh(preset=0)
    served(responder, hs.tap_field(hs.TAP_CM1, hs.RSVD))
    assert served(responder, hs.tap_field(hs.TAP_CM1, hs.INC))[hs.TAP_CM1] == hs.UPDATED
    assert responder.coefficients[hs.TAP_CM1] == 1


def test_step_onto_limit_is_updated_then_maximum():
    responder = fresh(preset=0)
    inc = hs.tap_field(hs.TAP_CP1, hs.INC)
    for value in range(1, 9):
        assert served(responder, inc, 0)[hs.TAP_CP1] == hs.NOT_UPDATED
        assert responder.coefficients[hs.TAP_CP1] == value
    assert served(responder, inc)[hs.TAP_CP1] == hs.MAXIMUM
    assert responder.coefficients[hs.TAP_CP1] == 8


def test_sum_limit_refuses_only_raising_steps():
    responder = fresh(preset=3)
    assert responder.magnitude_sum() == 48
    assert served(responder, hs.tap_field(hs.TAP_C0, hs.INC))[hs.TAP_C0] == hs.MAXIMUM
    assert served(responder, 0, hs.tap_field(hs.TAP_CP1, hs.DEC))[hs.TAP_CP1] == hs.MINIMUM
    assert served(responder, 0, hs.tap_field(hs.TAP_CM1, hs.INC))[hs.TAP_CM1] == hs.UPDATED
    assert responder.magnitude_sum() == 47


def test_tap_order_against_running_sum():
    responder = fresh(preset=3)
    served(responder, hs.tap_field(hs.TAP_C0, hs.DEC), 0)
    field = hs.tap_field(hs.TAP_CM2, hs.INC) | hs.tap_field(hs.TAP_CM1, hs.DEC) | hs.tap_field(hs.TAP_CP1, hs.INC)
    statuses = served(responder, field)
    assert statuses[hs.TAP_CM2] == hs.UPDATED
    assert statuses[hs.TAP_CM1] == hs.MINIMUM
    assert statuses[hs.TAP_CP1] == hs.UPDATED
    assert responder.coefficients == [3, -12, 29, -3]


def test_zero_coefficient_step_raises_magnitude():
    responder = fresh(preset=0)
    responder.sum_max = 40
    assert served(responder, hs.tap_field(hs.TAP_CM2, hs.DEC))[hs.TAP_CM2] == hs.MINIMUM
    assert served(responder, 0, hs.tap_field(hs.TAP_C0, hs.DEC))[hs.TAP_C0] == hs.UPDATED


@pytest.mark.parametrize("lost", [(), (0,), (1,), (0, 1), (2,), (3,), (4,), (0, 3), (1, 2, 3, 4, 5)])
@pytest.mark.parametrize("delay", [1, 2])
def test_handshake_applies_exactly_once_under_loss(lost, delay):
    responder = fresh(preset=0)
    result, engine = hs.run_handshake(responder, hs.CMD_INC, hs.TAP_CM1, lost=lost, delay=delay)
    assert result == hs.UPDATED
    assert responder.coefficients[hs.TAP_CM1] == 1
    assert engine.field == 0


def test_preset_handshake_waits_on_all_taps():
    responder = fresh(preset=0)
    result, _ = hs.run_handshake(responder, hs.CMD_PRESET, index=3, init=True)
    assert result == hs.UPDATED
    assert responder.coefficients == hs.DEFAULT_PRESETS[3]


def test_unanswered_request_fails_after_retries():
    responder = fresh()
    result, engine = hs.run_handshake(responder, hs.CMD_INC, hs.TAP_CP1)
    assert result == hs.RESULT_FAILED
    assert engine.timeouts == engine.retries + 1
    assert engine.retry_count == engine.retries


def test_limit_result_reported():
    responder = fresh(preset=3)
    result, _ = hs.run_handshake(responder, hs.CMD_INC, hs.TAP_C0)
    assert result == hs.MAXIMUM
    result, _ = hs.run_handshake(responder, hs.CMD_DEC, hs.TAP_CM2)
    assert result == hs.UPDATED


def test_written_cases_are_current(tmp_path):
    names = hs.write_cases(tmp_path)
    assert names
    for name in names:
        assert (CASES / ("%s.txt" % name)).read_text() == (tmp_path / ("%s.txt" % name)).read_text()


def test_every_outcome_is_covered():
    outcomes = set()
    for path in CASES.glob("*.txt"):
        for line in path.read_text().splitlines():
            words = line.split()
            if words and words[0] == "field":
                statuses = int(words[2], 16)
                outcomes.update((statuses >> (2 * t)) & 3 for t in range(4))
            elif words and words[0] == "sw":
                outcomes.add(int(words[4]))
    assert {hs.NOT_UPDATED, hs.UPDATED, hs.MINIMUM, hs.MAXIMUM, hs.RESULT_FAILED} <= outcomes


# FALLBACK TO THE RECOVERY PRESET

def settled(preset):
    responder = fresh(preset)
    responder.slot(True)
    return responder


def run_slots(responder, count, training=True):
    fell = 0
    for _ in range(count):
        fell += responder.slot(training)
    return fell


def test_fallback_after_the_slots_without_a_good_frame():
    responder = settled(preset=1)
    assert run_slots(responder, hs.DEFAULT_FALLBACK_SLOTS - 1) == 0
    assert responder.coefficients == hs.DEFAULT_PRESETS[1]
    assert run_slots(responder, 1) == 1
    assert responder.coefficients == hs.DEFAULT_RECOVERY_PRESET
    assert responder.valid
    assert responder.statuses == [hs.NOT_UPDATED] * 4
    assert responder.fallbacks == 1


def test_fallback_makes_invalid_coefficients_valid():
    responder = hs.Responder()
    responder.write_register(hs.REG_FALLBACK_CFG, 3)
    responder.write_register(hs.REG_RECOVERY_PRESET, hs.preset_word([1, -5, 33, -6]))
    responder.good_frame(0)
    responder.slot(True)
    assert run_slots(responder, 3) == 1
    assert responder.read_coefficients() == [1, -5, 33, -6]
    statuses = served(responder, hs.tap_field(hs.TAP_CP1, hs.INC))
    assert statuses[hs.TAP_CP1] == hs.NOT_UPDATED
    assert responder.read_coefficients() == [1, -5, 33, -6]


def test_good_frame_in_the_last_slot_prevents_the_fallback():
    responder = settled(preset=0)
    responder.write_register(hs.REG_FALLBACK_CFG, 4)
    run_slots(responder, 3)
    responder.good_frame(0)
    assert run_slots(responder, 1) == 0
    assert run_slots(responder, 3) == 0
    assert run_slots(responder, 1) == 1


def test_count_held_outside_training():
    responder = settled(preset=0)
    responder.write_register(hs.REG_FALLBACK_CFG, 4)
    run_slots(responder, 3)
    run_slots(responder, 1, training=False)
    assert run_slots(responder, 3) == 0
    assert run_slots(responder, 10, training=False) == 0
    assert run_slots(responder, 4) == 1


def test_no_second_fallback_until_cleared():
    responder = settled(preset=0)
    responder.write_register(hs.REG_FALLBACK_CFG, 2)
    assert run_slots(responder, 50) == 1
    responder.good_frame(0)
    responder.slot(True)
    assert run_slots(responder, 1) == 0
    assert run_slots(responder, 1) == 1
    run_slots(responder, 1, training=False)
    assert run_slots(responder, 2) == 1
    assert responder.fallbacks == 3


def test_zero_slots_turns_the_fallback_off():
    responder = settled(preset=2)
    responder.write_register(hs.REG_FALLBACK_CFG, 0)
    assert run_slots(responder, 70000) == 0
    assert responder.coefficients == hs.DEFAULT_PRESETS[2]


def test_fallback_reports_not_updated_and_a_held_preset_is_not_served_again():
    responder = settled(preset=0)
    responder.write_register(hs.REG_FALLBACK_CFG, 1)
    assert served(responder, hs.preset_field(1)) == [hs.UPDATED] * 4
    assert run_slots(responder, 2) == 1
    assert responder.coefficients == hs.DEFAULT_RECOVERY_PRESET
    assert responder.statuses == [hs.NOT_UPDATED] * 4
    assert served(responder, hs.preset_field(1)) == [hs.NOT_UPDATED] * 4
    assert responder.coefficients == hs.DEFAULT_RECOVERY_PRESET
    assert served(responder, 0) == [hs.NOT_UPDATED] * 4
    assert served(responder, hs.preset_field(1)) == [hs.UPDATED] * 4
    assert responder.coefficients == hs.DEFAULT_PRESETS[1]


def test_count_past_a_lowered_limit_falls_back_at_the_next_tick():
    responder = settled(preset=0)
    assert run_slots(responder, 10) == 0
    responder.write_register(hs.REG_FALLBACK_CFG, 5)
    assert run_slots(responder, 1) == 1
    assert run_slots(responder, 10) == 0


def test_first_frame_after_fallback_is_judged_against_the_last_good_frame():
    responder = settled(preset=0)
    responder.write_register(hs.REG_FALLBACK_CFG, 1)
    served(responder, hs.tap_field(hs.TAP_CM1, hs.INC))
    assert run_slots(responder, 2) == 1
    recovery = list(hs.DEFAULT_RECOVERY_PRESET)
    statuses = served(responder, hs.tap_field(hs.TAP_CM1, hs.INC))
    assert statuses == [hs.NOT_UPDATED] * 4
    assert responder.coefficients == recovery
    served(responder, 0)
    assert run_slots(responder, 2) == 1
    statuses = served(responder, hs.tap_field(hs.TAP_CM1, hs.INC))
    assert statuses == [hs.NOT_UPDATED] * 4
    assert responder.coefficients == recovery


def test_steps_refused_after_a_fallback_until_a_preset():
    responder = settled(preset=1)
    responder.write_register(hs.REG_FALLBACK_CFG, 1)
    assert run_slots(responder, 1) == 1
    recovery = list(hs.DEFAULT_RECOVERY_PRESET)
    assert served(responder, hs.tap_field(hs.TAP_CP1, hs.DEC))[hs.TAP_CP1] == hs.NOT_UPDATED
    served(responder, 0)
    assert served(responder, hs.tap_field(hs.TAP_C0, hs.INC))[hs.TAP_C0] == hs.NOT_UPDATED
    assert responder.coefficients == recovery
    served(responder, 0, hs.preset_field(2), 0)
    assert served(responder, hs.tap_field(hs.TAP_CP1, hs.DEC))[hs.TAP_CP1] == hs.UPDATED
    expected = list(hs.DEFAULT_PRESETS[2])
    expected[hs.TAP_CP1] -= 1
    assert responder.coefficients == expected


def test_receive_reset_clears_the_count():
    responder = settled(preset=0)
    responder.write_register(hs.REG_FALLBACK_CFG, 4)
    run_slots(responder, 3)
    responder.receive_reset()
    assert run_slots(responder, 3) == 0
    assert run_slots(responder, 1) == 1


def blocked_link(fallback_slots, slots=4000, blocked=hs.DEFAULT_PRESETS[0]):
    """Two responders whose coefficients each make the other side's frames unreadable."""
    sides = [hs.Responder(), hs.Responder()]
    for side in sides:
        side.write_register(hs.REG_FALLBACK_CFG, fallback_slots)
        side.coefficients = list(blocked)
    for number in range(slots):
        for side, other in ((sides[0], sides[1]), (sides[1], sides[0])):
            if other.coefficients != list(blocked):
                side.good_frame(0)
        for side in sides:
            side.slot(True)
        if all(side.coefficients != list(blocked) for side in sides):
            return number + 1, sides
    return None, sides


def test_fallback_breaks_the_two_sided_deadlock():
    slots, sides = blocked_link(hs.DEFAULT_FALLBACK_SLOTS)
    assert slots == hs.DEFAULT_FALLBACK_SLOTS
    assert [side.fallbacks for side in sides] == [1, 1]
    slots, sides = blocked_link(0)
    assert slots is None
    assert [side.fallbacks for side in sides] == [0, 0]
