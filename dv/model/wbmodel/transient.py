# =============================================================================
# transient.py : prompt angles of a carrier transient against the replay
# =============================================================================

import argparse
import math
import sys
from dataclasses import dataclass, field
from pathlib import Path

# cases is imported first, because it loads cases_loop after its own
# definitions and cases_loop needs them
from . import cases  # noqa: F401
from . import cases_loop, signal, tlm


@dataclass
class WindowBound:
    """Expected prompt angles of one channel's dumps in a window and the bound
    on the mean of the measured angles less the expected ones."""
    channel: int
    period: float
    seqs: list
    expected: list
    sigma: float = 0.0
    allowance: float = 0.0
    bound: float = 0.0
    parts: dict = field(default_factory=dict)


# -----------------------------------------------------------------------------
# Bound
# -----------------------------------------------------------------------------

def window_mean(angles, expected, first, period):
    differences = [cases_loop.wrap(angle - want, period)
                   for angle, want in zip(angles[first:], expected)]
    return sum(differences) / len(differences)


def window_bound(case, setup, channel, records, window_s):
    """Expected angles in the window, taken from the replay of section 5.3
    with noise-free prompts, and the bound on their mean deviation.

    The deviation is found as for the final phase of the short lock cases:
    the window mean moves by g_k per cycle of prompt angle at dump k, the
    measured angle of a dump in the window counting with its own noise.
    """
    sat = setup.satellite
    cn0 = 10.0 ** (sat.cn0_dbhz / 10.0) * sat.signal.pilot.weight ** 2
    period = 1.0 if setup.loop["coef_mode"] & cases_loop.MODE_PLL4Q else 0.5
    tracked = [record for record in records
               if record.channel == setup.index and record.stream == "T"]
    start = 8 * channel.dyn["blk_pos"]
    times = [(8 * record.blk + record.offset - start) / signal.SAMPLE_RATE for record in tracked]
    inside = [index for index, time in enumerate(times) if window_s[0] <= time < window_s[1]]
    if not inside or inside[-1] - inside[0] + 1 != len(inside):
        raise ValueError(f"{case.name}: no dumps of channel {setup.index} in the window")
    first, last = inside[0], inside[-1]

    # the replay ends with the window, so nothing after it is run
    dumps = [(record.blk, record.offset) for record in tracked[:last + 1]]
    block = dumps[-1][0] + 1
    _, angles = cases_loop.replay_phase(case, setup, channel, dumps, block)
    expected = angles[first:]

    variance = 0.0
    allowance = 0.0
    epoch_before = start
    for number, (dump_block, offset) in enumerate(dumps):
        epoch = 8 * dump_block + offset
        sigma = cases_loop.prompt_sigma_cycles(epoch - epoch_before, cn0)
        epoch_before = epoch
        moved = []
        for sign in (1.0, -1.0):
            nudges = [0.0] * len(dumps)
            nudges[number] = sign * cases_loop.NUDGE_CYCLES
            nudged = cases_loop.replay_phase(case, setup, channel, dumps, block, nudges)[1]
            moved.append(window_mean(nudged, expected, first, period))
        slope = (moved[0] - moved[1]) / (2.0 * cases_loop.NUDGE_CYCLES)
        variance += (slope * sigma) ** 2

        # a prompt near the discriminator's wrap may cross it
        folded = cases_loop.wrap(angles[number], period)
        edge = period / 2.0 - abs(folded)
        if edge < cases_loop.WRAP_SIGMAS * sigma:
            nudges = [0.0] * len(dumps)
            nudges[number] = math.copysign(edge + 2.0 * cases_loop.NUDGE_CYCLES, folded)
            crossed = cases_loop.replay_phase(case, setup, channel, dumps, block, nudges)[1]
            allowance = max(allowance, abs(window_mean(crossed, expected, first, period)))

    sigma = math.sqrt(variance)
    bound = cases_loop.LOCK_SIGMAS * cases_loop.LOCK_MARGIN * sigma + allowance
    prompt_arm = case.build.track_arms.index("p")
    model = [math.atan2(tlm.signed24(record.values[2 * prompt_arm + 1]),
                        tlm.signed24(record.values[2 * prompt_arm])) / (2.0 * math.pi)
             for record in tracked[first:last + 1]]
    result = WindowBound(setup.index, period, [record.seq for record in tracked[first:]],
                         expected, sigma, allowance, bound)
    result.parts = {"window_ms": [1e3 * window_s[0], 1e3 * window_s[1]], "dumps": len(inside),
                    "sigma_deg": round(360.0 * sigma, 4),
                    "wrap_allowance_deg": round(360.0 * allowance, 4),
                    "bound_deg": round(360.0 * bound, 4),
                    "model_mean_deg": round(360.0 * window_mean(model, expected, 0, period), 4)}
    return result


def window_text(case, bound):
    lines = [f"# {case.name}: mean prompt angle less the expected angle over a window",
             "# B ch phase_period bound_cycles",
             "# W ch seq expected_angle_cycles",
             f"B {bound.channel} {bound.period:.1f} {bound.bound:.6f}"]
    lines += [f"W {bound.channel} {seq:04x} {angle:.6f}"
              for seq, angle in zip(bound.seqs, bound.expected)]
    return "\n".join(lines) + "\n"


# -----------------------------------------------------------------------------
# Check of a run's records
# -----------------------------------------------------------------------------

def prompt_angles(path, channel, prompt_arm):
    """Prompt angle in cycles of every tracking record of a channel, by sequence number."""
    angles = {}
    for line in Path(path).read_text().splitlines():
        words = line.split()
        if not words or words[0] != "T" or int(words[1]) != channel:
            continue
        arms = int(words[5])
        if len(words) != 6 + 2 * arms or prompt_arm >= arms:
            raise ValueError(f"{path}: cannot parse '{line}'")
        i = tlm.signed24(int(words[6 + 2 * prompt_arm], 16) & tlm.MASK24)
        q = tlm.signed24(int(words[7 + 2 * prompt_arm], 16) & tlm.MASK24)
        angles[int(words[2], 16)] = math.atan2(q, i) / (2.0 * math.pi)
    return angles


def check(case_dir, records_path, prompt_arm):
    """Mean deviation of every windowed channel, and whether all are inside their bounds."""
    bounds = {}
    expected = {}
    for line in (Path(case_dir) / "transient.txt").read_text().splitlines():
        words = line.split()
        if not words or words[0].startswith("#"):
            continue
        if words[0] == "B" and len(words) == 4:
            bounds[int(words[1])] = (float(words[2]), float(words[3]))
        elif words[0] == "W" and len(words) == 4:
            expected.setdefault(int(words[1]), []).append((int(words[2], 16), float(words[3])))
        else:
            raise ValueError(f"transient.txt: cannot parse '{line}'")
    if not bounds or set(bounds) != set(expected):
        raise ValueError("transient.txt: a channel without a bound or without dumps")

    passed = True
    for channel, (period, bound) in sorted(bounds.items()):
        measured = prompt_angles(records_path, channel, prompt_arm)
        missing = [seq for seq, _ in expected[channel] if seq not in measured]
        if missing:
            print(f"transient: channel {channel} has no record of dump {missing[0]:04x}")
            passed = False
            continue
        deviations = [cases_loop.wrap(measured[seq] - angle, period)
                      for seq, angle in expected[channel]]
        mean = sum(deviations) / len(deviations)
        inside = abs(mean) <= bound
        passed &= inside
        print(f"transient: channel {channel} mean prompt angle off the expected by "
              f"{360.0 * mean:.2f} deg over {len(deviations)} dumps, bound {360.0 * bound:.2f} "
              f"deg, {'pass' if inside else 'FAIL'}")
    return passed


def main(argv=None):
    parser = argparse.ArgumentParser(
        prog="python3 -m wbmodel.transient",
        description="Check the prompt angles of a run's tracking records against the "
                    "transient.txt of its case.")
    parser.add_argument("case_dir", type=Path)
    parser.add_argument("records", type=Path)
    parser.add_argument("--build", default="large", choices=sorted(tlm.BUILDS))
    args = parser.parse_args(argv)
    prompt_arm = tlm.BUILDS[args.build].track_arms.index("p")
    try:
        passed = check(args.case_dir, args.records, prompt_arm)
    except (OSError, ValueError) as error:
        print(f"transient: {error}")
        passed = False
    print(f"TRANSIENT RESULT: {'PASS' if passed else 'FAIL'}")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
