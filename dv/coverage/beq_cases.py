#!/usr/bin/env python3
import argparse
import sys
from multiprocessing import Pool
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2]))

from dv.eqmodel import adapt, adapt_cases, channels, gen_cases, model  # noqa: E402

SCENARIOS = {
    "adapt_freeze": adapt_cases.freeze_case,
    "adapt_commit": adapt_cases.commit_case,
    "adapt_limits": adapt_cases.limits_case,
    "adapt_cold30": adapt_cases.cold_case,
    "adapt_mode_switch": adapt_cases.mode_switch_case,
    "adapt_gap": adapt_cases.gap_case,
    "adapt_monitor": adapt_cases.monitor_case,
    "adapt_gear": adapt_cases.gear_case,
    "adapt_reset_coef": adapt_cases.reset_coef_case,
    "adapt_limit_below": adapt_cases.limit_below_case,
    "adapt_commit_beyond": adapt_cases.commit_beyond_case,
    "adapt_commit_beyond_update": adapt_cases.commit_beyond_update_case,
}
NOISY = ("adapt_mode_switch", "adapt_monitor")
ADAPT_CHANNELS = (3, 5, 11)


# SCENARIOS AT ANOTHER LANE COUNT
# The scenario builders of the model write 112 lanes into their setup and
# thresholds. Each worker rebinds those helpers, so that the same accesses,
# freezes and gaps are written for the coverage lane count.

def use_lanes(lanes):
    setup, scenario, threshold = adapt_cases.setup, adapt_cases.scenario, adapt_cases.window_threshold
    adapt_cases.setup = lambda access, _lanes, *args, **kwargs: setup(access, lanes, *args, **kwargs)
    adapt_cases.window_threshold = lambda _lanes, *args, **kwargs: threshold(lanes, *args, **kwargs)

    def scenario_at(*args, **kwargs):
        kwargs["lanes"] = lanes
        return scenario(*args, **kwargs)

    adapt_cases.scenario = scenario_at


def scenario_case(name, lanes):
    chan_set = channels.read()
    if name == "adapt_cold30":
        chan = chan_set[adapt_cases.COLD_CHANNEL]
    elif name in NOISY:
        chan = adapt_cases.noisy(chan_set[adapt_cases.COLD_CHANNEL])
    else:
        chan = chan_set[adapt_cases.SCENARIO_CHANNEL]
    return SCENARIOS[name](gen_cases.channel_words, chan)


# EVERY COEFFICIENT AT EACH LIMIT
# Limits two steps above the reset value, then two steps below it, on every
# adapted coefficient at once, each group loaded by a commit. With U 1 every
# update is a boundary, so each clamp shows in the active set.

def clamps_case(lanes, post=gen_cases.DEFAULT_POST, words=360):
    chan = channels.read()[adapt_cases.SCENARIO_CHANNEL]
    access = adapt_cases.Access()
    edge = adapt_cases.setup(access, lanes, irq=adapt.IRQ_LIMIT) + 10
    reset = adapt.set_to_coefs(model.reset_taps(post), model.RESET_LEVEL, model.RESET_H1)
    adapted = [c for c in range(post + 3) if c != adapt.MAIN] + [adapt.LEVEL, adapt.H1]
    for low, high in ((2, 3), (-3, -2), (None, None)):
        for c in adapted:
            word = adapt.limit_reset(c) if low is None else adapt.limit_word(reset[c] + low, reset[c] + high, c)
            edge = access.write(edge, "LIMIT0", word, c) + adapt_cases.APB_SPACING
        edge = access.write(edge, "COMMIT", 1) + 60
        edge = access.reads_of(edge, ("LIMIT_FLAGS", "IRQ_STATUS"))
        edge = access.write(edge, "LIMIT_FLAGS", 0x1FFF) + adapt_cases.APB_SPACING
        edge = access.write(edge, "IRQ_STATUS", adapt.IRQ_LIMIT) + adapt_cases.APB_SPACING
        edge = access.coefs(edge, post) + 20
    notes = ["limits of every adapted coefficient two steps above its reset value, then two below, then the reset"
             " limits, each group followed by a commit, U 1"]
    return adapt_cases.scenario(gen_cases.channel_words, chan, "adapt_clamps", words, 0, access, notes)


# CASES BY NAME

def specs(lanes):
    chan_set = channels.read()
    words = gen_cases.AGREE_WORDS
    post = gen_cases.DEFAULT_POST
    short = chan_set[gen_cases.LANES16_CHANNEL]
    gap = chan_set[gen_cases.GAP_CHANNEL]
    sets = chan_set[gen_cases.SET_CHANNEL]
    option = chan_set[gen_cases.POST_CHANNEL]
    out = {
        f"l{lanes}_agree": lambda: gen_cases.channel_case(short, f"l{lanes}_agree", short.solution(post, "mmse"),
                                                          7 * words // 2, lanes),
        f"l{lanes}_h05": lambda: gen_cases.channel_case(short, f"l{lanes}_h05", short.solution(post, "half"),
                                                        7 * words // 2, lanes),
        f"l{lanes}_gap": lambda: gen_cases.channel_case(gap, f"l{lanes}_gap", gap.solution(post, "mmse"), words, lanes,
                                                        valid=gen_cases.gap_valid(words)),
        f"l{lanes}_set_change": lambda: gen_cases.channel_case(sets, f"l{lanes}_set_change",
                                                               sets.solution(post, "mmse"),
                                                               4 * gen_cases.SET_SPACING, lanes,
                                                               sets=gen_cases.set_change_sets(sets, post)),
        f"l{lanes}_random": lambda: gen_cases.random_case(f"l{lanes}_random", lanes, post),
        f"adapt_l{lanes}": lambda: adapt_cases.build_adapt_case(gen_cases.channel_words, short, f"adapt_l{lanes}",
                                                               lanes, post, 16 * 2000 // lanes),
    }
    quarter = chan_set[gen_cases.QUARTER_CHANNEL]
    out[f"mlsd_quarter_l{lanes}_agree"] = lambda: gen_cases.channel_case(
        quarter.stressed(), f"mlsd_quarter_l{lanes}_agree", gen_cases.solution(quarter, post, "stress_mmse"),
        7 * words // 2, lanes)
    out[f"adapt_gap_lane0_l{lanes}"] = lambda: adapt_cases.gap_lane0_case(
        gen_cases.channel_words, chan_set[adapt_cases.SCENARIO_CHANNEL], f"adapt_gap_lane0_l{lanes}", lanes)
    for index in ADAPT_CHANNELS:
        chan = chan_set[index]
        for mode, label in ((1, "mlsd"), (0, "dfe")):
            name = f"adapt_{chan.name}_{label}_l{lanes}"
            out[name] = (lambda c=chan, n=name, m=mode: adapt_cases.channel_adapt_case(
                gen_cases.channel_words, c, n, adapt_cases.ADAPT_WORDS, m, lanes=lanes))
    for taps in (2, 8):
        out[f"p{taps}_agree_l{lanes}"] = (lambda p=taps: gen_cases.channel_case(
            option, f"p{p}_agree_l{lanes}", option.solution(p, "mmse"), words, lanes))
        out[f"p{taps}_random_l{lanes}"] = (lambda p=taps: gen_cases.random_case(f"p{p}_random_l{lanes}", lanes, p))
        out[f"adapt_p{taps}_l{lanes}"] = (lambda p=taps: adapt_cases.build_adapt_case(
            gen_cases.channel_words, option, f"adapt_p{p}_l{lanes}", lanes, p, 400))
    for name in SCENARIOS:
        out[f"{name}_l{lanes}"] = (lambda n=name: scenario_case(n, lanes))
    out[f"adapt_clamps_l{lanes}"] = lambda: clamps_case(lanes)
    return out


def write_one(task):
    name, lanes, outdir = task
    use_lanes(lanes)
    case = specs(lanes)[name]()
    case.name = name
    case.write(outdir)
    return name


def main():
    parser = argparse.ArgumentParser(description="write the Bataan-EQ cases of the coverage lane count")
    parser.add_argument("outdir")
    parser.add_argument("--lanes", type=int, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    args = parser.parse_args()
    Path(args.outdir).mkdir(parents=True, exist_ok=True)
    names = sorted(specs(args.lanes), key=lambda n: not n.startswith("adapt_"))
    with Pool(args.jobs) as pool:
        for name in pool.imap_unordered(write_one, [(n, args.lanes, args.outdir) for n in names]):
            print(name)


if __name__ == "__main__":
    main()
