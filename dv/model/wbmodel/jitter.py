# =============================================================================
# jitter.py : closed-loop PLL jitter against the thermal-noise figure
# =============================================================================

import argparse
import math
import sys
import time
from pathlib import Path

import numpy as np

# cases first, because it loads the loop cases in its own order
from . import cases  # noqa: F401
from . import cases_loop, codes, loopvec, program, signal, tlm
from .loop import MODE_AID, MODE_HW, unsigned
from .program import ChannelSetup
from .signal import BAND_L1, Satellite, Scenario

CHUNK = 45000
TOLERANCE = 0.20


# -----------------------------------------------------------------------------
# Samples made on demand
# -----------------------------------------------------------------------------

class StreamLevels:
    """Quantized L1 levels of a scenario, made chunk by chunk as they are read.

    Noise comes from a generator seeded by the chunk index, so a range read
    twice returns the same samples.
    """

    def __init__(self, scenario, keep=4):
        self.scenario = scenario
        self.cache = {}
        self.keep = keep
        power = sum(2.0 / signal.SAMPLE_RATE * 10.0 ** (sat.cn0_dbhz / 10.0)
                    for sat in scenario.satellites if sat.signal.band == BAND_L1)
        self.sigma = math.sqrt(1.0 + power)

    def chunk(self, index):
        if index not in self.cache:
            if len(self.cache) >= self.keep:
                del self.cache[min(self.cache)]
            self.cache[index] = self.make(index)
        return self.cache[index]

    def make(self, index):
        scenario = self.scenario
        sample_index = np.arange(index * CHUNK, (index + 1) * CHUNK, dtype=np.int64)
        rng = np.random.default_rng([scenario.seed, index])
        values = rng.standard_normal(CHUNK)
        for sat in scenario.satellites:
            power = 2.0 / signal.SAMPLE_RATE * 10.0 ** (sat.cn0_dbhz / 10.0)
            amplitude = math.sqrt(2.0 * power)
            cycles = sat.carrier_cycles_at(sample_index, scenario.intermediate_hz[BAND_L1])
            angle = 2.0 * np.pi * (cycles + sat.carrier_phase)
            for component in sat.signal.components():
                levels = signal.component_levels(sat, component, sample_index)
                carrier = -np.sin(angle) if component.quadrature else np.cos(angle)
                values += amplitude * component.weight * levels * carrier
        return signal.quantize(values, self.sigma, scenario.threshold)

    def read(self, start, stop):
        parts = []
        while start < stop:
            index = start // CHUNK
            end = min(stop, (index + 1) * CHUNK)
            parts.append(self.chunk(index)[start - index * CHUNK:end - index * CHUNK])
            start = end
        return np.concatenate(parts)


class _BandView:
    def __init__(self, stream):
        self.stream = stream

    def __getitem__(self, item):
        return self.stream.read(item.start, item.stop)


class Levels:
    def __init__(self, stream):
        self.view = _BandView(stream)

    def __getitem__(self, band):
        if band != BAND_L1:
            raise IndexError("only band L1 is made")
        return self.view


# -----------------------------------------------------------------------------
# Closed loop
# -----------------------------------------------------------------------------

def thermal_jitter_deg(bandwidth, cn0_dbhz, integration):
    cn0 = 10.0 ** (cn0_dbhz / 10.0)
    return 360.0 / (2.0 * math.pi) * math.sqrt(bandwidth / cn0 * (1.0 + 1.0 / (2.0 * integration * cn0)))


def replay_line(before, after, record, if_word):
    """One unit test vector of a loop update of the run, in the loopvec format."""
    rate, loop_row = before
    new_rate, new_loop = after
    values = [unsigned(value, 24) for value in record.values]
    packed = loopvec.pack_record(record.seq, record.blk, record.offset, values)
    return " ".join(["0", "0", f"{unsigned(if_word, 32):08x}", loopvec.hex_row("RATE", rate),
                     loopvec.hex_row("LOOP", loop_row),
                     loopvec.hex_record(packed, loopvec.ARMS["small"]), "1",
                     loopvec.hex_row("RATE", new_rate), loopvec.hex_row("LOOP", new_loop)])


def phase_errors(seconds, seed=1, cn0_dbhz=45.0, bandwidth=10.0, prn=8, replay=None,
                 updates=None):
    """True carrier phase error in cycles after every dump.

    With a list as replay, every loop update is appended to it as a unit
    test vector, and the run stops after `updates` updates when that is given.
    """
    sat = Satellite(signal.gps_ca(prn), doppler_hz=1200.0, code_phase=100.3, cn0_dbhz=cn0_dbhz,
                    carrier_phase=0.3, data_seed=prn)
    blocks = int(round(seconds * signal.SAMPLE_RATE / 8))
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=seed)
    intermediate = scenario.intermediate_hz[BAND_L1]
    setup = ChannelSetup(0, sat, code=codes.gps_ca_code(prn), el_spacing=11, track_len=1)
    setup.loop = cases_loop.loop_row(setup, intermediate, MODE_HW | MODE_AID, pll_bw=bandwidth,
                                     dll_bw=1.0)
    channel = program.initial_channel(setup, tlm.SMALL, intermediate, {})
    runner = tlm.FastChannel(tlm.SMALL, channel, Levels(StreamLevels(scenario)), {})
    runner.if_words = {BAND_L1: cases_loop.if_word(intermediate), signal.BAND_L5: 0}

    errors = []
    while runner.dyn["blk_pos"] != blocks:
        if updates is not None and len(errors) >= updates:
            break
        record = runner.run_to_dump(blocks)
        runner.records.clear()
        if record is None:
            continue
        before = (dict(runner.rate), dict(runner.loop))
        tlm.after_dump(runner, record)
        if replay is not None:
            if len(runner.loop_log) != 1:
                raise AssertionError("a tracking dump of the run made no loop update")
            replay.append(replay_line(before, runner.loop_log[0][1:], record,
                                      runner.if_words[BAND_L1]))
        runner.loop_log.clear()
        sample = 8 * runner.dyn["blk_pos"]
        truth = sat.carrier_cycles_at(sample, intermediate) + sat.carrier_phase
        errors.append((runner.dyn["carr_phase"] / 2.0 ** 32 - truth) % 1.0)
    return np.array(errors)


def jitter_deg(errors):
    """Standard deviation of the error, folded for the Costas half-cycle ambiguity."""
    angle = np.angle(np.mean(np.exp(4j * np.pi * errors))) / (4.0 * np.pi)
    folded = (errors - angle + 0.25) % 0.5 - 0.25
    return 360.0 * float(np.std(folded))


def main(argv=None):
    parser = argparse.ArgumentParser(prog="python3 -m wbmodel.jitter",
                                     description="Closed-loop PLL jitter of the bit-exact model.")
    parser.add_argument("--seconds", type=float, default=6.0, help="signal length")
    parser.add_argument("--settle", type=float, default=0.3, help="seconds left out at the start")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--cn0", type=float, default=45.0)
    parser.add_argument("--bandwidth", type=float, default=10.0)
    parser.add_argument("--replay", type=Path,
                        help="write every loop update as a unit test vector of the small build")
    parser.add_argument("--updates", type=int,
                        help="stop after this many updates and skip the jitter figure")
    args = parser.parse_args(argv)

    start = time.time()
    replay = [] if args.replay else None
    errors = phase_errors(args.seconds, args.seed, args.cn0, args.bandwidth, replay=replay,
                          updates=args.updates)
    if replay is not None:
        args.replay.parent.mkdir(parents=True, exist_ok=True)
        args.replay.write_text("\n".join(replay) + "\n")
        print(f"loop replay: {len(replay)} updates written to {args.replay}")
    if args.updates is not None:
        return 0 if len(errors) == args.updates else 1
    kept = errors[int(args.settle * 1000):]
    measured = jitter_deg(kept)
    expected = thermal_jitter_deg(args.bandwidth, args.cn0, 1e-3)
    ratio = measured / expected
    passed = abs(ratio - 1.0) <= TOLERANCE
    print(f"loop jitter: {args.cn0:.1f} dB-Hz, Bn {args.bandwidth:.1f} Hz, T 1 ms, "
          f"{len(kept)} dumps, {time.time() - start:.0f} s")
    print(f"  measured {measured:.3f} deg, thermal noise {expected:.3f} deg, ratio {ratio:.3f}")
    print(f"{'PASS' if passed else 'FAIL'} loop_jitter")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
