import argparse
import sys
from multiprocessing import Pool
from pathlib import Path

import numpy as np

if __package__ in (None, ""):
    sys.path.insert(0, str(Path(__file__).resolve().parents[2]))
    import dv.eqmodel  # noqa: F401
    __package__ = "dv.eqmodel"

from . import adapt, adapt_cases, channels, gen_cases, model

GENERATOR = "dv/eqmodel/adapt_target.py"
TABLE_FILE = channels.CASES / "adapt_target.txt"
LANES = 112
POST = 5
LIMIT_DB = 1.0
CHANNELS_NEEDED = 11
HELD_WORDS = 3 << adapt_cases.CONV_WIN
SWEEP = [(5, 10, 6144, 0), (7, 10, 6144, 0), (6, 9, 6144, 0), (6, 11, 6144, 0), (6, 10, 4096, 0),
         (6, 10, 8000, 0), (6, 10, 6144, 1), (6, 10, 6144, 2), (6, 10, 3072, 1), (6, 10, 1536, 2)]


def record_mmse(levels, adc):
    """Float MMSE of the record itself: main tap 1.0, other taps, L and h1 free."""
    return channels.solve(levels, adc, POST)[3]


def measure(task):
    """MSE per sample of the last window ending at or before 2^20 symbols, from the reset set."""
    index, mu_fast, mu_slow, fast_sets, u_log2 = task
    chan = channels.read()[index]
    words = adapt_cases.conv_words(LANES)
    name = f"conv_{chan.name}"
    adc, sent = gen_cases.channel_words(chan, name, words, LANES)
    writes = {
        0: (adapt.ADDR["ADAPT_CTRL"], adapt.ctrl_word(1, u_log2)),
        1: (adapt.ADDR["ADAPT_GEAR"], adapt.gear_word(mu_fast, mu_slow, fast_sets)),
        2: (adapt.ADDR["MON_CTRL"], adapt.mon_word(1, adapt_cases.CONV_WIN, adapt_cases.CONV_WIN)),
    }
    set0 = adapt.set_to_coefs(*adapt_cases.reset_set(POST))
    stim = adapt.Stimulus(LANES, POST, adapt_cases.code_for(chan, POST), adc, np.ones(words, dtype=bool), set0,
                          0, writes, [], [])
    engine = adapt.Engine(stim, tail=adapt.LAT_MSE + 1)
    result = engine.run()
    last = [w for w in result.windows if (w[0] + 1) * LANES <= adapt_cases.CONV_SYMBOLS][-1]
    mse = last[1] / window_samples()
    own = record_mmse(sent.reshape(-1), adc.reshape(-1))
    held = held_mse(chan, adc[:HELD_WORDS])
    final = [int(v) for v in engine.used[words - 1][:POST + 3]] + [int(engine.used[words - 1][adapt.LEVEL]),
                                                                  int(engine.used[words - 1][adapt.H1])]
    return index, (mu_fast, mu_slow, fast_sets, u_log2), mse, own, final, held


def held_mse(chan, adc):
    """MSE per sample of the channel file's MMSE set, rounded to the coefficient formats and not adapted."""
    solution = gen_cases.solution(chan, POST, "mmse")
    words = adc.shape[0]
    writes = {0: (adapt.ADDR["MON_CTRL"], adapt.mon_word(1, adapt_cases.CONV_WIN, adapt_cases.CONV_WIN))}
    set0 = adapt.set_to_coefs(solution.taps, solution.level, solution.h1)
    stim = adapt.Stimulus(LANES, POST, adapt_cases.code_for(chan, POST), adc, np.ones(words, dtype=bool), set0,
                          0, writes, [], [])
    result = adapt.Engine(stim, tail=adapt.LAT_MSE + 1).run()
    return np.mean([w[1] for w in result.windows]) / window_samples()


def window_samples():
    """Samples of a monitor window, in quarter LSBs squared, so that the MSE divides to y LSBs squared."""
    return (1 << adapt_cases.CONV_WIN) * LANES // adapt.STRIDE * model.LEVEL_ONE ** 2


def table(rows, channel_set):
    lines = []
    within = 0
    for index, gears, mse, own, final, held in sorted(rows):
        chan = channel_set[index]
        mmse = gen_cases.solution(chan, POST, "mmse").mse
        excess = 10 * np.log10(mse / mmse)
        within += excess <= LIMIT_DB
        lines.append(f"{chan.name} {chan.loss_db:5.2f} dB  mse {mse:7.3f}  mmse {mmse:7.3f} ({own:7.3f} on the"
                     f" record)  excess {excess:5.2f} dB  rounded MMSE set {10 * np.log10(held / mmse):5.2f} dB"
                     f"  set {final}")
    return within, lines


def main(argv=None):
    parser = argparse.ArgumentParser(description="adaptation target: MSE after 2^20 symbols against the MMSE")
    parser.add_argument("--jobs", type=int, default=4)
    parser.add_argument("--sweep", action="store_true", help="also try other gear settings")
    parser.add_argument("--write", action="store_true", help="write the table of the reset gears")
    args = parser.parse_args(argv)
    channel_set = channels.read()
    reset = (adapt.MU_FAST_RESET, adapt.MU_SLOW_RESET, adapt.FAST_SETS_RESET, 0)
    settings = [reset]
    if args.sweep:
        settings += SWEEP
    with Pool(args.jobs) as pool:
        rows = pool.map(measure, [(i, *s) for s in settings for i in range(len(channel_set))])
    for s in settings:
        within, lines = table([r for r in rows if r[1] == s], channel_set)
        print(f"MU_FAST {s[0]} MU_SLOW {s[1]} FAST_SETS {s[2]} U_LOG2 {s[3]}: {within} of {len(channel_set)}"
              f" within {LIMIT_DB} dB")
        for line in lines:
            print("  " + line)
        if args.write and s == reset:
            write_table(rows, s, channel_set)


def write_table(rows, gears, channel_set):
    lines = [
        f"# generated by {GENERATOR}, do not edit",
        f"# adaptation from the reset set on the conv records, MU_FAST {gears[0]}, MU_SLOW {gears[1]},"
        f" FAST_SETS {gears[2]}, U_LOG2 {gears[3]}",
        f"# MSE per sample of the last {1 << adapt_cases.CONV_WIN}-word window ending at or before"
        f" {adapt_cases.CONV_SYMBOLS} symbols, y LSBs squared",
        f"# held: the channel file's MMSE set rounded to the coefficient formats, not adapted, first {HELD_WORDS}"
        " words",
        "# channel loss_db mse mmse mmse_record excess_db held_mse held_excess_db",
    ]
    for index, g, mse, own, _, held in sorted(r for r in rows if r[1] == gears):
        chan = channel_set[index]
        mmse = gen_cases.solution(chan, POST, "mmse").mse
        lines.append(f"{chan.name} {chan.loss_db:.2f} {mse:.3f} {mmse:.3f} {own:.3f} {10 * np.log10(mse / mmse):.2f}"
                     f" {held:.3f} {10 * np.log10(held / mmse):.2f}")
    TABLE_FILE.write_text("\n".join(lines) + "\n")


if __name__ == "__main__":
    main()
