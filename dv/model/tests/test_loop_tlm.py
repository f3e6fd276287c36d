# =============================================================================
# test_loop_tlm.py : closed-loop channel model
# =============================================================================

import dataclasses
import unittest

import numpy as np

from wbmodel import cases, cases_loop, loop, signal, tlm
from wbmodel.loop import MODE_AID, MODE_CARR3, MODE_DLL2, MODE_DLLPOW, MODE_HW, MODE_PLL4Q
from wbmodel.program import ChannelSetup
from wbmodel.signal import BAND_L1, Satellite, Scenario


def short_code_case(modes, commits=None, blocks=2400):
    """127-chip code channels with the given loop modes on one signal."""
    sat = Satellite(signal.custom_lfsr(cases.M7, BAND_L1, 10.23e6), doppler_hz=1500.0,
                    code_phase=40.6, cn0_dbhz=55.0, carrier_phase=0.2)
    scenario = Scenario(samples=8 * blocks, satellites=[sat], seed=71)
    setups = []
    for index, mode in enumerate(modes):
        setup = ChannelSetup(index, sat, code=cases.M7, track_len=1 + index % 2,
                             el_spacing=3 + index, doppler_error_hz=40.0 * index,
                             code_offset=0.1 * index)
        setup.loop = cases_loop.loop_row(setup, scenario.intermediate_hz[BAND_L1], mode,
                                         pll_bw=20.0, fll_bw=5.0 * index, dll_bw=2.0)
        setups.append(setup)
    case = cases_loop.LoopCase("short", "short code", tlm.LARGE, cases_loop.formats(), blocks,
                               scenario, setups)
    levels = cases.file_levels(case, cases.case_levels(case))[1]
    channels = cases.channels(case, {})
    for channel, extra in zip(channels, commits or []):
        channel.commits = extra
    return case, channels, levels


class ClosedLoopTest(unittest.TestCase):

    def run_both(self, case, channels, levels):
        results = []
        for plain in (True, False):
            records, final = tlm.run_channels(case.build, channels, levels, {}, case.blocks,
                                              plain=plain, if_words=cases_loop.if_words(case))
            rows = {index: (state["rate"], state["loop"], state["dyn"]) for index, state in final.items()}
            results.append(([record.line() for record in records], rows))
        return results

    def test_plain_and_vectorized_paths_agree(self):
        modes = [MODE_HW | MODE_AID, MODE_HW | MODE_PLL4Q | MODE_CARR3 | MODE_DLL2,
                 MODE_HW | MODE_DLLPOW | MODE_AID | loop.MODE_FLL2Q, MODE_AID]
        shadow_rate = {"carr_freq": 0x3690_0000, "code_rate": 0x3A30_0000}
        new_mode = {name: 0 for name in tlm.LOOP_FIELDS}
        new_mode.update(coef_mode=MODE_HW | MODE_AID, coef_pll_k1=9000, coef_pll_s1=16,
                        coef_dll_k1=3000, coef_dll_s1=16)
        commits = [[tlm.Commit(600, tlm.GRP_CARR_FREQ | tlm.GRP_CODE_RATE, shadow_rate)],
                   [tlm.Commit(900, tlm.GRP_EPOCH_ADJ, {"epoch_adj": 3})],
                   [tlm.Commit(700, tlm.GRP_LOOP, dict(new_mode, coef_mode=MODE_AID))],
                   [tlm.Commit(1000, tlm.GRP_LOOP, new_mode)]]
        case, channels, levels = short_code_case(modes, commits)
        plain, fast = self.run_both(case, channels, levels)
        self.assertEqual(plain[0], fast[0])
        self.assertEqual(plain[1], fast[1])
        # every channel ran its loop, the switched ones only part of the time
        _, final = tlm.run_channels(case.build, channels, levels, {}, case.blocks,
                                    if_words=cases_loop.if_words(case))
        dumps = {index: sum(1 for line in fast[0] if line.startswith(f"T {index} "))
                 for index in range(4)}
        updates = {index: len(state["loop_log"]) for index, state in final.items()}
        self.assertEqual(updates[0], dumps[0])
        self.assertEqual(updates[1], dumps[1])
        self.assertTrue(0 < updates[2] < dumps[2])
        self.assertTrue(0 < updates[3] < dumps[3])
        # the shadow carrier word re-seeded the integrator at its dump
        applied = [entry for entry in final[0]["loop_log"] if entry[0].blk >= 600][0]
        self.assertEqual(applied[1]["carr_freq"], shadow_rate["carr_freq"])
        self.assertEqual(loop.signed(applied[2]["int_freq"], 48),
                         loop.signed(shadow_rate["carr_freq"], 32) << 16)

    def test_software_loop_channels_unchanged(self):
        case, channels, levels = short_code_case([MODE_AID | MODE_CARR3, 0])
        with_words, final = tlm.run_channels(case.build, channels, levels, {}, case.blocks,
                                             if_words=cases_loop.if_words(case))
        without, _ = tlm.run_channels(case.build, channels, levels, {}, case.blocks)
        self.assertEqual([record.line() for record in with_words],
                         [record.line() for record in without])
        self.assertEqual(final[0]["loop"], tlm.full_loop(channels[0].loop))

    def test_loop_changes_records(self):
        case, channels, levels = short_code_case([MODE_HW | MODE_AID])
        closed, final = tlm.run_channels(case.build, channels, levels, {}, case.blocks,
                                         if_words=cases_loop.if_words(case))
        opened, _ = tlm.run_channels(case.build, channels, levels, {}, case.blocks)
        self.assertEqual(closed[0].line(), opened[0].line())
        self.assertNotEqual([record.line() for record in closed],
                            [record.line() for record in opened])
        self.assertEqual(final[0]["loop"]["out_seq"], closed[-1].seq)


class PullInTest(unittest.TestCase):
    """The bit-exact loop pulls in the top-level case's errors over a longer run."""

    def test_carrier_and_code_pull_in(self):
        case = cases_loop.loop_pull_in()
        blocks = 150 * cases.SAMPLE_MS
        case = dataclasses.replace(case, blocks=blocks,
                                   scenario=dataclasses.replace(case.scenario, samples=8 * blocks))
        levels = cases.file_levels(case, cases.case_levels(case))[1]
        _, final = tlm.run_channels(case.build, cases.channels(case, {}), levels, {}, blocks,
                                    if_words=cases_loop.if_words(case))
        sat = case.setups[0].satellite
        word_hz = signal.SAMPLE_RATE / 2 ** 32
        true_hz = case.scenario.intermediate_hz[BAND_L1] + sat.doppler_hz
        log = final[0]["loop_log"]
        first = loop.signed(log[0][1]["carr_freq"], 32) * word_hz - true_hz
        last = [loop.signed(rate["carr_freq"], 32) * word_hz - true_hz for _, rate, _ in log[-20:]]
        self.assertGreater(abs(first), 40.0)
        self.assertLess(abs(np.mean(last)), 5.0)
        dll_first = [loop.signed(row["out_disc_dll"], 16) for _, _, row in log[5:25]]
        dll_last = [loop.signed(row["out_disc_dll"], 16) for _, _, row in log[-20:]]
        self.assertLess(abs(np.mean(dll_last)), abs(np.mean(dll_first)))
        self.assertEqual(final[0]["loop"]["sat"], 0)
