# =============================================================================
# test_lock.py : expected phase of the short lock cases
# =============================================================================

import unittest

from wbmodel import cases, cases_loop, detune
from wbmodel.cases_loop import LOCK_MARGIN, LOCK_SIGMAS, lock_bounds, replay_phase, run_model, wrap


def model_run(name):
    case = cases.CASES[name]()
    levels = cases.file_levels(case, cases.case_levels(case))[1]
    channels, records, final, _ = run_model(case, levels, cases.code_ram(case))
    return case, channels, records, final


def dumps_of(records, index):
    return [(record.blk, record.offset) for record in records
            if record.channel == index and record.stream == "T"]


class ExpectedPhaseTest(unittest.TestCase):

    def test_replay_pulls_toward_lock_point(self):
        # Started on the lock point and the true Doppler, the replayed loop
        # must hold the phase, and started 10 degrees behind it, it must pull
        # the error in without changing its sign.
        case, channels, records, final = model_run("accept_short")
        for start_deg in (0.0, -10.0):
            for setup in case.setups:
                pilot = setup.satellite.signal.pilot
                setup.carrier_offset = -(1.0 / 16.0 + 0.25 * pilot.quadrature
                                         + 0.5 * (pilot.weight < 0) + start_deg / 360.0)
            channels = cases.channels(case, cases.code_ram(case))
            for setup, channel in zip(case.setups, channels):
                block = final[setup.index]["dyn"]["blk_pos"]
                error, _ = replay_phase(case, setup, channel, dumps_of(records, setup.index),
                                        block)
                error_deg = 360.0 * error
                if start_deg == 0.0:
                    self.assertLess(abs(error_deg), 0.2, f"channel {setup.index}")
                else:
                    self.assertTrue(0.9 * start_deg < error_deg < 0.0,
                                    f"channel {setup.index}: {error_deg:.2f} degrees")

    def test_model_within_bound(self):
        for name in ("accept_short", "loop_pull_in_20ms"):
            case, channels, records, final = model_run(name)
            for bound in lock_bounds(case, channels, final, records):
                deviation = wrap(bound.model[1] - bound.expected_phase, bound.phase_period)
                self.assertLessEqual(abs(deviation), bound.phase_cycles, f"{name} {bound.channel}")

    def test_wrong_gain_leaves_bound(self):
        # The check must be able to fail: a doubled gain moves the replayed
        # phase of every channel beyond its bound.
        for name, gain in (("accept_short", "pll"), ("loop_pull_in_20ms", "fll")):
            case, channels, records, final = model_run(name)
            bounds = {bound.channel: bound for bound in lock_bounds(case, channels, final, records)}
            for setup, channel in zip(case.setups, channels):
                bound = bounds[setup.index]
                for item in detune.GROUPS[gain]:
                    detune.scale_gain(channel.loop, item, 2.0)
                block = final[setup.index]["dyn"]["blk_pos"]
                error, _ = replay_phase(case, setup, channel, dumps_of(records, setup.index), block)
                moved = wrap(error - bound.expected_phase, bound.phase_period)
                self.assertGreater(abs(moved), bound.phase_cycles, f"{name} {setup.index}")

    def test_bound_parts(self):
        case, channels, records, final = model_run("loop_pull_in_20ms")
        bound = lock_bounds(case, channels, final, records)[0]
        sigma = bound.parts["replay_sigma_deg"] / 360.0
        allowance = bound.parts["wrap_allowance_deg"] / 360.0
        self.assertAlmostEqual(bound.phase_cycles, LOCK_SIGMAS * LOCK_MARGIN * sigma + allowance)
        self.assertGreater(allowance, 0.0)


if __name__ == "__main__":
    unittest.main()
