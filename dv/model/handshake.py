import argparse
import random
from pathlib import Path

# FIELD CODES
HOLD, INC, DEC, RSVD = 0, 1, 2, 3
NOT_UPDATED, UPDATED, MINIMUM, MAXIMUM = 0, 1, 2, 3
RESULT_FAILED = 4
CMD_INC, CMD_DEC, CMD_PRESET = 1, 2, 3
PRESET_BIT = 8
PIDX_LSB = 9
READY_BIT = 8
TAPS = 4

# REGISTER OFFSETS
REG_FALLBACK_CFG = 0x03C
REG_TAP_LIMIT0 = 0x040
REG_SUM_LIMIT = 0x050
REG_RECOVERY_PRESET = 0x054
REG_PRESET0 = 0x060

DEFAULT_MIN = [-8, -20, 16, -20]
DEFAULT_MAX = [8, 8, 48, 8]
DEFAULT_SUM_MAX = 48
DEFAULT_PRESETS = [
    [0, 0, 40, 0],
    [0, -6, 40, 0],
    [0, -10, 34, -2],
    [2, -12, 30, -4],
]
DEFAULT_FALLBACK_SLOTS = 1024
DEFAULT_RECOVERY_PRESET = [2, -12, 30, -4]

CRC_POLY = 0x1021
CRC_SEED = 0xFFFF
MARKER = 0xECC78A4A


def crc16(request, status):
    crc = CRC_SEED
    data = ((request & 0xFFFF) << 16) | (status & 0xFFFF)
    for i in range(31, -1, -1):
        feedback = ((crc >> 15) & 1) ^ ((data >> i) & 1)
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= CRC_POLY
    return crc


def tap_field(tap, code):
    return (code & 3) << (2 * tap)


def preset_field(index):
    return (1 << PRESET_BIT) | ((index & 3) << PIDX_LSB)


def request_code(field, tap):
    code = (field >> (2 * tap)) & 3
    return HOLD if code == RSVD else code


def status_code(field, tap):
    return (field >> (2 * tap)) & 3


def pack_status(statuses, ready=0):
    value = 0
    for tap, code in enumerate(statuses):
        value |= (code & 3) << (2 * tap)
    return value | ((ready & 1) << READY_BIT)


def pack_coefficients(coefficients):
    value = 0
    for tap, coefficient in enumerate(coefficients):
        value |= (coefficient & 0x7F) << (8 * tap)
    return value


def to_signed7(value):
    value &= 0x7F
    return value - 128 if value & 0x40 else value


class Responder:
    """Serves request fields of good frames against the local coefficients.

    slot() ends one frame slot and runs the fallback to the recovery preset.
    """

    def __init__(self):
        self.minimum = list(DEFAULT_MIN)
        self.maximum = list(DEFAULT_MAX)
        self.sum_max = DEFAULT_SUM_MAX
        self.presets = [list(p) for p in DEFAULT_PRESETS]
        self.fallback_slots = DEFAULT_FALLBACK_SLOTS
        self.recovery_preset = list(DEFAULT_RECOVERY_PRESET)
        self.fallbacks = 0
        self.receive_reset()

    def receive_reset(self):
        self.coefficients = [0] * TAPS
        self.valid = False
        self.statuses = [NOT_UPDATED] * TAPS
        self.last_request = None
        self.slot_count = 0
        self.good_in_slot = False
        self.fallen = False
        self.refusing = False

    def slot(self, counting):
        """Ends a frame slot. counting is True while the supervisor is in training
        or failed. Returns True when the responder fell back in this slot."""
        good = self.good_in_slot
        self.good_in_slot = False
        if good or not counting:
            self.slot_count = 0
            self.fallen = False
            return False
        self.slot_count = min(self.slot_count + 1, 0xFFFF)
        if self.fallback_slots == 0 or self.fallen or self.slot_count < self.fallback_slots:
            return False
        self.coefficients = list(self.recovery_preset)
        self.valid = True
        self.statuses = [NOT_UPDATED] * TAPS
        self.refusing = True
        self.fallen = True
        self.fallbacks = min(self.fallbacks + 1, 0xFFFF)
        return True

    def read_coefficients(self):
        return list(self.coefficients) if self.valid else [0] * TAPS

    def magnitude_sum(self):
        return sum(abs(c) for c in self.coefficients)

    def write_register(self, address, data):
        if REG_TAP_LIMIT0 <= address < REG_TAP_LIMIT0 + 4 * TAPS:
            tap = (address - REG_TAP_LIMIT0) // 4
            self.minimum[tap] = to_signed7(data)
            self.maximum[tap] = to_signed7(data >> 8)
        elif address == REG_SUM_LIMIT:
            self.sum_max = data & 0x1FF
        elif address == REG_FALLBACK_CFG:
            self.fallback_slots = data & 0xFFFF
        elif address == REG_RECOVERY_PRESET:
            self.recovery_preset = [to_signed7(data >> (8 * t)) for t in range(TAPS)]
        elif REG_PRESET0 <= address < REG_PRESET0 + 16:
            index = (address - REG_PRESET0) // 4
            self.presets[index] = [to_signed7(data >> (8 * t)) for t in range(TAPS)]
        else:
            raise ValueError("register 0x%03X is not modelled" % address)

    def good_frame(self, request):
        """Applies one good frame and returns the tap statuses."""
        self.good_in_slot = True
        if self.last_request is None:
            self.last_request = request
            return list(self.statuses)
        last = self.last_request
        preset_now = (request >> PRESET_BIT) & 1
        preset_last = (last >> PRESET_BIT) & 1

        if preset_now:
            if not preset_last:
                index = (request >> PIDX_LSB) & 3
                self.coefficients = list(self.presets[index])
                self.valid = True
                self.refusing = False
                self.statuses = [UPDATED] * TAPS
        else:
            if preset_last:
                self.statuses = [NOT_UPDATED] * TAPS
            running = self.magnitude_sum()
            for tap in range(TAPS):
                code = request_code(request, tap)
                if code == HOLD:
                    self.statuses[tap] = NOT_UPDATED
                    continue
                if request_code(last, tap) != HOLD:
                    continue
                if not self.valid or self.refusing:
                    self.statuses[tap] = NOT_UPDATED
                    continue
                value = self.coefficients[tap]
                if code == INC:
                    raises = value >= 0
                    if value >= self.maximum[tap] or (raises and running >= self.sum_max):
                        self.statuses[tap] = MAXIMUM
                        continue
                    value += 1
                else:
                    raises = value <= 0
                    if value <= self.minimum[tap] or (raises and running >= self.sum_max):
                        self.statuses[tap] = MINIMUM
                        continue
                    value -= 1
                running += 1 if raises else -1
                self.coefficients[tap] = value
                self.statuses[tap] = UPDATED
        self.last_request = request
        return list(self.statuses)


class RequestEngine:
    """Four-phase request engine at frame granularity.

    Every call of frame() takes the status field of a good frame (or None for a
    frame slot without one) and returns the request field to send next.
    """

    def __init__(self, hold_min=8, timeout=32, retries=3):
        self.hold_min = hold_min
        self.timeout = timeout
        self.retries = retries
        self.state = "idle"
        self.field = 0
        self.result = None
        self.timeouts = 0
        self.retry_count = 0

    def start(self, command, tap=0, index=0, init=True):
        self.command, self.tap, self.index = command, tap, index
        if command == CMD_PRESET:
            self.level = preset_field(index)
            self.taps = list(range(TAPS))
        else:
            self.level = tap_field(tap, INC if command == CMD_INC else DEC)
            self.taps = [tap]
        self.result = None
        self.field = 0
        self.state = "init" if init else "send"
        self.slots = 0
        self.timer = 0
        self.retries_left = self.retries
        if not init:
            self.field = self.level

    def busy(self):
        return self.state not in ("idle", "done")

    def _expire(self):
        self.timer += 1
        if self.timer < self.timeout:
            return False
        self.timeouts += 1
        self.timer = 0
        if self.retries_left > 0:
            self.retries_left -= 1
            self.retry_count += 1
            return False
        self.result = RESULT_FAILED
        self.state = "done"
        self.field = 0
        return True

    def frame(self, status):
        if self.state == "init":
            self.slots += 1
            if self.slots > self.hold_min and status is not None and all(
                status_code(status, t) == NOT_UPDATED for t in range(TAPS)
            ):
                self.state = "send"
                self.field = self.level
                self.timer = 0
                self.retries_left = self.retries
            elif self.slots > self.hold_min:
                self._expire()
        elif self.state == "send":
            if status is not None and all(status_code(status, t) != NOT_UPDATED for t in self.taps):
                self.seen = status_code(status, self.tap) if self.command != CMD_PRESET else UPDATED
                self.state = "hold"
                self.field = 0
                self.timer = 0
                self.retries_left = self.retries
            else:
                self._expire()
        elif self.state == "hold":
            if status is not None and all(status_code(status, t) == NOT_UPDATED for t in self.taps):
                self.result = self.seen
                self.state = "done"
            else:
                self._expire()
        return self.field


def run_handshake(responder, command, tap=0, index=0, lost=(), delay=1, init=False, limit=2000):
    """Runs one handshake of a request engine against a responder.

    Frames from the engine with an index in lost are dropped before the
    responder, as a CRC error would drop them.  The responder's status reaches
    the engine delay frames later.  Returns the result and the engine.
    """
    engine = RequestEngine()
    engine.start(command, tap, index, init=init)
    pipeline = [None] * delay
    field = engine.field
    for number in range(limit):
        if number not in lost:
            statuses = responder.good_frame(field)
            pipeline.append(pack_status(statuses))
        else:
            pipeline.append(None)
        field = engine.frame(pipeline.pop(0))
        if not engine.busy():
            return engine.result, engine
    raise RuntimeError("handshake did not end")


# DIRECTED CASES

class CaseWriter:
    """Collects the steps of one case and their expected outcomes."""

    def __init__(self, name, title):
        self.name = name
        self.lines = ["# %s" % title]
        self.local = Responder()          # our responder, served by the partner's fields
        self.partner = Responder()        # the partner's, served by our software requests
        self.partner.coefficients = list(DEFAULT_PRESETS[0])
        self.steps = 0

    def write(self, address, data):
        self.local.write_register(address, data)
        self.lines.append("write %03x %08x" % (address, data & 0xFFFFFFFF))

    def field(self, request):
        statuses = self.local.good_frame(request)
        self.steps += 1
        self.lines.append(
            "field %04x %02x %d %d %d %d %d"
            % (request, pack_status(statuses), int(self.local.valid), *self.local.read_coefficients())
        )

    def handshake(self, command, tap=0, index=0):
        field = preset_field(index) if command == CMD_PRESET else tap_field(tap, INC if command == CMD_INC else DEC)
        self.field(field)
        self.field(0)

    def software(self, command, tap=0, index=0):
        partner = self.partner
        if partner.last_request is None:
            partner.good_frame(0)
        result, _ = run_handshake(partner, command, tap, index)
        partner.good_frame(0)
        self.lines.append("sw %d %d %d %d %d %d %d %d" % (command, tap, index, result, *partner.coefficients))

    def text(self):
        return "\n".join(self.lines) + "\n"


def limit_word(minimum, maximum):
    return (minimum & 0x7F) | ((maximum & 0x7F) << 8)


def preset_word(values):
    return sum((v & 0x7F) << (8 * t) for t, v in enumerate(values))


def software_walk(case, rng, count):
    """Our software requests to the partner: presets, walks to limits."""
    case.software(CMD_PRESET, index=0)
    for _ in range(9):
        case.software(CMD_INC, TAP_CP1)
    case.software(CMD_PRESET, index=3)
    case.software(CMD_INC, TAP_C0)
    case.software(CMD_DEC, TAP_CP1)
    case.software(CMD_DEC, TAP_C0)
    for index in (1, 2):
        case.software(CMD_PRESET, index=index)
        for tap in range(TAPS):
            case.software(CMD_INC, tap)
            case.software(CMD_DEC, tap)
    for _ in range(count):
        command = rng.choice((CMD_INC, CMD_DEC, CMD_INC, CMD_DEC, CMD_PRESET))
        case.software(command, rng.randrange(TAPS), rng.randrange(4))


TAP_CM2, TAP_CM1, TAP_C0, TAP_CP1 = 0, 1, 2, 3


def case_limits(rng):
    case = CaseWriter("limits", "per-tap limits, steps before a preset, written limits")
    case.field(0)
    case.handshake(CMD_INC, TAP_CP1)
    case.handshake(CMD_PRESET, index=0)
    for _ in range(9):
        case.handshake(CMD_INC, TAP_CP1)
    for _ in range(3):
        case.handshake(CMD_INC, TAP_C0)
    case.write(REG_TAP_LIMIT0 + 4 * TAP_CP1, limit_word(-3, 5))
    case.handshake(CMD_INC, TAP_CP1)
    for _ in range(13):
        case.handshake(CMD_DEC, TAP_CP1)
    case.write(REG_TAP_LIMIT0 + 4 * TAP_C0, limit_word(36, 40))
    for _ in range(6):
        case.handshake(CMD_DEC, TAP_C0)
    for _ in range(10):
        case.handshake(CMD_INC, TAP_CM2)
    case.write(REG_SUM_LIMIT, 80)
    for _ in range(12):
        case.handshake(CMD_DEC, TAP_CM1)
    case.software(CMD_INC, TAP_CP1)
    software_walk(case, rng, 6)
    return case


def case_sum(rng):
    case = CaseWriter("sum", "sum-of-magnitudes limit, running sum, limit written while in use")
    case.field(0)
    case.handshake(CMD_PRESET, index=3)
    case.handshake(CMD_INC, TAP_C0)
    case.handshake(CMD_DEC, TAP_CP1)
    case.handshake(CMD_INC, TAP_CM2)
    case.handshake(CMD_DEC, TAP_CM1)
    case.handshake(CMD_DEC, TAP_C0)
    case.handshake(CMD_INC, TAP_CM2)
    case.handshake(CMD_INC, TAP_CM2)
    case.handshake(CMD_INC, TAP_CM1)
    case.handshake(CMD_DEC, TAP_CM1)
    case.handshake(CMD_DEC, TAP_CM1)
    case.write(REG_SUM_LIMIT, 40)
    for tap in range(TAPS):
        case.handshake(CMD_INC, tap)
        case.handshake(CMD_DEC, tap)
    case.write(REG_SUM_LIMIT, 48)
    case.write(REG_PRESET0 + 4, preset_word([-1, -4, 36, -3]))
    case.handshake(CMD_PRESET, index=1)
    for _ in range(6):
        case.handshake(CMD_DEC, TAP_CM2)
    for _ in range(3):
        case.handshake(CMD_DEC, TAP_CP1)
    software_walk(case, rng, 10)
    return case


def case_tap_order(rng):
    case = CaseWriter("taporder", "several tap edges in one frame against the running sum")
    case.field(0)
    case.handshake(CMD_PRESET, index=3)
    case.handshake(CMD_DEC, TAP_C0)
    case.field(tap_field(TAP_CM2, INC) | tap_field(TAP_CM1, DEC) | tap_field(TAP_C0, INC) | tap_field(TAP_CP1, INC))
    case.field(0)
    case.field(tap_field(TAP_CM2, DEC) | tap_field(TAP_CM1, INC) | tap_field(TAP_C0, INC) | tap_field(TAP_CP1, DEC))
    case.field(0)
    case.field(tap_field(TAP_CM1, INC) | tap_field(TAP_C0, INC) | tap_field(TAP_CP1, INC))
    case.field(0)
    for _ in range(24):
        field = 0
        for tap in range(TAPS):
            field |= tap_field(tap, rng.choice((HOLD, INC, DEC, INC, DEC)))
        case.field(field)
        case.field(0)
    software_walk(case, rng, 8)
    return case


def case_presets(rng):
    case = CaseWriter("presets", "presets, preset with tap requests, index change while the bit stays set")
    case.field(0)
    for index in range(4):
        case.handshake(CMD_PRESET, index=index)
    both = preset_field(1) | tap_field(TAP_CM1, INC) | tap_field(TAP_CP1, DEC)
    case.field(both)
    case.field(tap_field(TAP_CM1, INC) | tap_field(TAP_CP1, DEC))
    case.field(0)
    case.field(preset_field(2))
    case.field(preset_field(0))
    case.field(preset_field(0) | tap_field(TAP_C0, DEC))
    case.field(tap_field(TAP_C0, DEC))
    case.field(tap_field(TAP_C0, INC))
    case.field(0)
    case.write(REG_PRESET0 + 8, preset_word([1, -5, 33, -6]))
    case.handshake(CMD_PRESET, index=2)
    case.handshake(CMD_DEC, TAP_CP1)
    case.field(preset_field(3) | tap_field(TAP_CM2, DEC))
    case.field(tap_field(TAP_CM2, INC))
    case.field(0)
    software_walk(case, rng, 8)
    return case


def case_levels(rng):
    case = CaseWriter("levels", "repeated levels, direct increment and decrement changes, reserved codes")
    case.field(0)
    case.field(tap_field(TAP_CM1, INC))
    case.field(0)
    case.handshake(CMD_PRESET, index=0)
    case.field(tap_field(TAP_CM1, INC))
    case.field(tap_field(TAP_CM1, DEC))
    case.field(tap_field(TAP_CM1, INC))
    case.field(0)
    case.field(tap_field(TAP_CM1, DEC))
    case.field(tap_field(TAP_CM1, DEC) | tap_field(TAP_C0, DEC))
    case.field(tap_field(TAP_CM1, INC) | tap_field(TAP_C0, DEC))
    case.field(tap_field(TAP_CM1, RSVD) | tap_field(TAP_C0, DEC))
    case.field(tap_field(TAP_CM1, DEC) | tap_field(TAP_C0, RSVD))
    case.field(tap_field(TAP_CM1, DEC) | tap_field(TAP_C0, INC))
    case.field(0xF800 | tap_field(TAP_CP1, DEC))
    case.field(0xF800)
    case.field(0x7800 | tap_field(TAP_CP1, INC))
    case.field(0)
    software_walk(case, rng, 8)
    return case


def case_random(rng):
    case = CaseWriter("random", "random request fields")
    case.field(0)
    case.handshake(CMD_PRESET, index=rng.randrange(4))
    for _ in range(80):
        if rng.random() < 0.08:
            field = preset_field(rng.randrange(4))
        else:
            field = 0
            for tap in range(TAPS):
                field |= tap_field(tap, rng.choice((HOLD, HOLD, INC, DEC, RSVD)))
        case.field(field)
    case.field(0)
    software_walk(case, rng, 12)
    return case


CASES = [case_limits, case_sum, case_tap_order, case_presets, case_levels, case_random]


def write_cases(directory, seed=7):
    directory = Path(directory)
    directory.mkdir(parents=True, exist_ok=True)
    names = []
    for number, build in enumerate(CASES):
        case = build(random.Random(seed + number))
        (directory / ("%s.txt" % case.name)).write_text(case.text())
        names.append(case.name)
    return names


def main():
    parser = argparse.ArgumentParser(description="write the directed handshake cases")
    parser.add_argument("--out", default=str(Path(__file__).resolve().parents[1] / "tests" / "cases" / "handshake"))
    parser.add_argument("--seed", type=int, default=7)
    arguments = parser.parse_args()
    for name in write_cases(arguments.out, arguments.seed):
        print(name)


if __name__ == "__main__":
    main()
