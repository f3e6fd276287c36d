# =============================================================================
# test_meas.py : measurement records against hand-worked and true values
# =============================================================================

import math
import random
import unittest

import numpy as np

from wbmodel import cases, cases_meas, codes, meas, program, signal, tlm
from wbmodel.signal import BAND_L1, BAND_L5, Satellite

from tests.test_tlm import random_channel, simple_channel

TWO32 = 1 << 32


def latch(channel, block, sample, build=tlm.LARGE, plain=False, blocks=None):
    levels = np.ones((2, 8 * (blocks or block + 2)), dtype=np.int8)
    arm = meas.Arm(block, sample, 1, armed=[channel.index])
    meas.measure(build, [channel], levels, {}, [arm], plain)
    return arm.records[channel.index]


class HandWorkedTest(unittest.TestCase):
    """64-chip code at one chip per 16 samples, prompt delay 11, epoch at sample 0."""

    def test_code_phase_and_prompt_count(self):
        record = latch(simple_channel(), 12, 4)
        # leading sample 100 - 11 = 89 is chip 5 plus 9/16
        self.assertEqual((record.chip, record.frac), (5, 0x9000_0000))
        self.assertEqual(record.prim, 1)

    def test_prompt_epoch_sample_counts(self):
        # prompt epochs at samples 11 and 1035
        for m, prim in ((32, 1), (1034, 1), (1035, 2), (1036, 2)):
            record = latch(simple_channel(), m // 8, m % 8)
            self.assertEqual((record.reason, record.prim), (meas.REASON_NONE, prim), f"m = {m}")

    def test_start_after_the_index(self):
        # 8 s > m - 32 for s = 0 and m = 31 leaves no delay line to latch from
        record = latch(simple_channel(), 3, 7)
        self.assertEqual(record.words(), [0x10F, 0, 0, 0, 0, 0, 3, 7])

    def test_secondary_index(self):
        channel = simple_channel(cfg={"sec_en": 1}, sec={"sec_chips": 0b10, "sec_len": 2})
        before = latch(channel, 1034 // 8, 1034 % 8)
        self.assertEqual((before.chip, before.frac, before.sec), (63, 0xF000_0000, 0))
        at = latch(channel, 1035 // 8, 1035 % 8)
        self.assertEqual((at.chip, at.frac, at.sec, at.prim), (0, 0, 1, 2))
        self.assertEqual(latch(channel, 2059 // 8, 2059 % 8).sec, 0)

    def test_carrier(self):
        # 2^29 per sample: 96 samples make 12 cycles, sample 4 adds half a cycle
        record = latch(simple_channel(rate={"carr_freq": 1 << 29}), 12, 4)
        self.assertEqual((record.cycles, record.phase), (12, 1 << 31))

    def test_negative_carrier(self):
        channel = simple_channel(rate={"carr_freq": (-(1 << 29)) & 0xFFFFFFFF},
                                 dyn={"carr_phase": 1 << 28})
        record = latch(channel, 12, 4)
        self.assertEqual((record.cycles, record.phase), ((-13) & 0xFFFFFFFF, (1 << 28) + (1 << 31)))

    def test_carrier_just_wrapped(self):
        # Phase theta at block 12 below 2^16 after a block that wrapped. The
        # count moves by floor((theta + i w) / 2^32) on top of the cycles of
        # the 12 blocks before, found by summing theta_0 + 96 w.
        cycles = 712437006
        rows = (
            (-1, 0x7FCA, 4, 0, 0x7FC6),
            (-4000, 20000, 4, 0, 4000),
            (-4369, 30583, 7, 0, 0),
            (-4369, 30582, 7, -1, 0xFFFF_FFFF),
            (0x7FFF_FFFF, 2, 2, 48 + 1, 0),
            (0x5555_5555, 0x1234, 3, 32 + 1, 0x1233),
            (-715827883, 2, 6, -16 - 1, 0),
        )
        for word, theta, sample, moved, phase in rows:
            channel = simple_channel(rate={"carr_freq": word & 0xFFFFFFFF},
                                     dyn={"carr_phase": (theta - 96 * word) & 0xFFFFFFFF,
                                          "carr_cycles": cycles})
            for plain in (True, False):
                record = latch(channel, 12, sample, plain=plain)
                self.assertEqual((record.cycles, record.phase),
                                 ((cycles + moved) & 0xFFFFFFFF, phase), f"word {word}")

    def test_rate_commit_before_the_index(self):
        # the dump at block 129 applies a double rate from block 130; prompt
        # delay 11 puts sample 1042 - 11 = 1031 in block 128 at the old rate
        channel = simple_channel()
        channel.commits = [tlm.Commit(129, tlm.GRP_CODE_RATE | tlm.GRP_CARR_FREQ,
                                      {"code_rate": 1 << 29, "carr_freq": 1 << 29})]
        record = latch(channel, 130, 2)
        self.assertEqual((record.chip, record.frac), (0, 7 << 28))
        self.assertEqual((record.cycles, record.phase), (0, 1 << 30))
        # leading sample 1045 is chip 65 at block 130, then five steps of 1/8 chip
        record = latch(channel, 132, 0)
        self.assertEqual((record.chip, record.frac), (1, 5 << 29))

    def test_record_words(self):
        record = meas.MeasRecord(3, 0x1FF, 0x1234, 5, chip=100, frac=0xDEADBEEF, prim=0xFFFE,
                                 sec=99, cycles=7, phase=0x8000_0001)
        self.assertEqual(record.words(), [0xFF01, 100, 0xDEADBEEF, 0x63FFFE, 7, 0x8000_0001,
                                          0x1234, 5])
        missed = meas.MeasRecord(3, 2, 0x1234, 5, reason=meas.REASON_OVERRUN, chip=100)
        self.assertEqual(missed.words(), [0x20B, 0, 0, 0, 0, 0, 0x1234, 5])

    def test_arm_and_start_rules(self):
        self.assertTrue(meas.arm_refused(107, 100))
        self.assertFalse(meas.arm_refused(108, 100))
        self.assertFalse(meas.arm_refused(100 + (1 << 31) - 1, 100))
        self.assertTrue(meas.arm_refused(100 + (1 << 31), 100))
        self.assertTrue(meas.arm_refused(5, 0xFFFF_FFFF))
        self.assertFalse(meas.arm_refused(7, 0xFFFF_FFFF))
        # start block s is missed when 8 s > m - 32
        for block in (10, 1):
            for start in range(block - 8, block + 3):
                for sample in range(8):
                    m = 8 * block + sample
                    self.assertEqual(meas.start_missed(start & 0xFFFFFFFF, block), 8 * start > m - 32)

    def test_status(self):
        arm = meas.Arm(9, 0, 3, armed=[0, 5])
        self.assertEqual(arm.status(), 0x0300_0201)
        arm.records[5] = meas.MeasRecord(5, 3, 9, 0, reason=meas.REASON_START)
        self.assertEqual(arm.status(), 0x0301_0201)
        arm.records[0] = meas.MeasRecord(0, 3, 9, 0)
        self.assertEqual(arm.status(), 0x0302_0203)
        self.assertEqual(meas.Arm(9, 0, 4).status(), 0x0400_0003)


class PathTest(unittest.TestCase):

    def test_plain_and_fast_agree(self):
        rng = random.Random(1312)
        for trial in range(30):
            build = tlm.LARGE if trial % 3 else tlm.SMALL
            channel = random_channel(rng, build)
            levels = np.array(rng.choices([-3, -1, 1, 3], k=2 * 8 * 200), dtype=np.int8).reshape(2, -1)
            ram = {index: rng.getrandbits(32) for index in range(2 * codes.SLOT_WORDS)}
            first = 8 * (channel.dyn["blk_pos"] + 4) + 24
            indices = sorted(rng.sample(range(first, 8 * 199), 3))
            results = []
            for plain in (True, False):
                arms = [meas.Arm(m // 8, m % 8, n + 1, armed=[0]) for n, m in enumerate(indices)]
                meas.measure(build, [channel], levels, ram, arms, plain)
                results.append([arm.records[0].words() for arm in arms])
            self.assertEqual(results[0], results[1], f"trial {trial}")

    def test_straight_stepping(self):
        # without a commit the leading phase is a plain count of steps from the start
        rng = random.Random(77)
        for trial in range(20):
            channel = random_channel(rng, tlm.LARGE)
            channel.commits = []
            start = channel.dyn["blk_pos"]
            m = rng.randrange(8 * start + 40, 8 * 150)
            record = latch(channel, m // 8, m % 8, blocks=160)
            prompt = tlm.arm_delays(tlm.LARGE, channel.cfg["el_spacing"], channel.cfg["vv_spacing"])["p"]
            chip, frac, index, _ = meas.leading_phase(channel.cfg, channel.sec, channel.rate, channel.dyn,
                                                      m - prompt - 8 * start)
            self.assertEqual((record.chip, record.frac, record.sec), (chip, frac, index), f"trial {trial}")
            phase = channel.dyn["carr_phase"] + (m - 8 * start) * tlm.signed32(channel.rate["carr_freq"])
            self.assertEqual(record.phase, phase & 0xFFFFFFFF)
            self.assertEqual(record.cycles, (channel.dyn["carr_cycles"] + (phase >> 32)) & 0xFFFFFFFF)


class TrueDelayTest(unittest.TestCase):
    """Latched values against the signal generator's own code and carrier phase."""

    def test_within_one_quantum(self):
        m7 = codes.LfsrCode(127, codes.LfsrConfig(0x60, 0x40, 0x7F, 0), codes.LfsrConfig(0, 0, 0, 0), 0)
        satellites = (
            (Satellite(signal.gps_ca(3), doppler_hz=2150.0, code_phase=700.25, carrier_phase=0.4),
             dict(code=codes.gps_ca_code(3), el_spacing=11, vv_spacing=16)),
            (Satellite(signal.gps_l5(1), doppler_hz=-3100.0, code_phase=10225.7, carrier_phase=0.02),
             dict(code=codes.gps_l5_code(1), secondary=codes.SECONDARY["NH20"], el_spacing=2,
                  vv_spacing=4)),
            (Satellite(signal.galileo_e5a(2), doppler_hz=4400.0, code_phase=30.9, carrier_phase=0.1),
             dict(code=codes.galileo_e5a_code(2), secondary=codes.SECONDARY["CS20"], el_spacing=1,
                  vv_spacing=1)),
            (Satellite(signal.custom_lfsr(m7, BAND_L1, 10.23e6), doppler_hz=-900.0, code_phase=126.99),
             dict(code=m7, el_spacing=8, vv_spacing=8, start_block=37)),
        )
        rng = random.Random(5)
        intermediate = {BAND_L1: 9.55e6, BAND_L5: 11.3e6}
        checked = 0
        for sat, options in satellites:
            setup = program.ChannelSetup(0, sat, **options)
            band = sat.signal.band
            channel = program.initial_channel(setup, tlm.LARGE, intermediate[band], {})
            start = setup.start_block
            prompt = tlm.arm_delays(tlm.LARGE, setup.el_spacing, setup.vv_spacing)["p"]
            length = sat.signal.length
            sec_len = channel.sec["sec_len"]
            rate = channel.rate["code_rate"]
            rate_error = abs(rate - sat.chip_rate / signal.SAMPLE_RATE * TWO32)
            freq = intermediate[band] + sat.doppler_hz
            word = tlm.signed32(channel.rate["carr_freq"])
            freq_error = abs(word - freq / signal.SAMPLE_RATE * TWO32)
            levels = np.zeros((2, 8 * (start + 3000)), dtype=np.int8)
            indices = sorted(rng.sample(range(8 * start + 40, 8 * (start + 2990)), 6))
            arms = [meas.Arm(m // 8, m % 8, 1, armed=[0]) for m in indices]
            meas.measure(tlm.LARGE, [channel], levels, {}, arms)
            for arm in arms:
                m, record = arm.index, arm.records[0]
                where = f"{sat.signal.name} m = {m}"

                # one quantum: the fraction LSB and the rate word's rounding over the run
                steps = m - prompt - (8 * start - 32)
                quantum = (2.0 + rate_error * steps) / TWO32
                self.assertLess(quantum, 0.01 * rate / TWO32)
                true = sat.code_phase_at(m)
                latched = record.chip + record.frac / TWO32
                error = (latched - true + length / 2) % length - length / 2
                self.assertLessEqual(abs(error), quantum, where)

                # secondary index and prompt count follow the true code period
                period = math.floor(true) // length
                if abs(true - round(true / length) * length) > quantum:
                    self.assertEqual(record.sec, period % sec_len, where)
                    self.assertEqual(record.prim, period % (1 << 16), where)

                # carrier cycles and phase from the row's start phase
                elapsed = freq * (m - 8 * start) / signal.SAMPLE_RATE
                expected = channel.dyn["carr_phase"] / TWO32 + elapsed
                latched_carrier = tlm.signed32(record.cycles) + record.phase / TWO32
                carrier_quantum = (2.0 + freq_error * (m - 8 * start)) / TWO32
                self.assertLessEqual(abs(latched_carrier - expected), carrier_quantum, where)
                checked += 1
        self.assertEqual(checked, 24)


class MeasCaseTest(unittest.TestCase):
    """The top-level cases put the index where their descriptions say."""

    @staticmethod
    def model_arms(case, drop_commits=False):
        levels = cases.file_levels(case, cases.case_levels(case))[1]
        ram = cases.code_ram(case)
        channels = cases.channels(case, ram)
        if drop_commits:
            for channel in channels:
                channel.commits = []
        plan = case.script.args[0]
        return meas.measure(case.build, channels, levels, ram,
                            cases_meas.plan_arms(case, plan, channels)), channels

    def test_visit_bounds(self):
        self.assertEqual(cases_meas.visit_bounds(0, 16, [42, 100], 130),
                         [16, 32, 43, 59, 75, 91, 101, 117, 133])

    def test_samples_cover_offsets_epoch_and_dump(self):
        case = cases_meas.meas_samples()
        arms, _ = self.model_arms(case)
        self.assertEqual({arm.sample for arm in arms}, set(range(8)))
        dumps = {(record.blk, record.offset) for record in cases.model_records(case)
                 if record.channel == 0 and record.stream == "T"}
        dump_blocks = {block for block, _ in dumps}
        self.assertTrue(any((arm.block, arm.sample) in dumps for arm in arms))
        self.assertTrue(any(arm.block in dump_blocks and (arm.block, arm.sample) not in dumps
                            for arm in arms))
        self.assertTrue(all(not record.missed for arm in arms for record in arm.records.values()))

    def test_rate_change_reaches_the_record(self):
        case = cases_meas.meas_rate_change()
        with_commit, channels = self.model_arms(case)
        without, _ = self.model_arms(case, drop_commits=True)
        first, old = with_commit[0].records, without[0].records
        target = channels[0].commits[0].target
        self.assertEqual(with_commit[0].block, target + 1)
        # prompt delay 16: old code rate, new carrier; prompt delay 2: new code rate
        self.assertEqual((first[0].chip, first[0].frac), (old[0].chip, old[0].frac))
        self.assertNotEqual(first[0].phase, old[0].phase)
        self.assertNotEqual(first[1].frac, old[1].frac)

    def test_carrier_wrap_indices(self):
        case = cases_meas.meas_carrier_wrap()
        arms, channels = self.model_arms(case)
        plan = case.script.args[0]
        self.assertEqual([arm.sample for arm in arms], list(cases_meas.WRAP_SAMPLES))
        self.assertEqual(sorted(arm.sample for arm in arms), list(range(1, 8)))

        # MEAS_BLK - 1 lies in the visit of MEAS_BLK for every channel
        bounds = cases_meas.visit_bounds(0, plan.threshold, [], case.blocks)
        for number, arm in enumerate(arms):
            self.assertNotIn(arm.block, [0] + bounds)
            self.assertIn(plan.visit_ends[number][1], bounds)
            self.assertLess(arm.block - plan.visit_ends[number][1], plan.threshold)

        # The reported case: word -1, phase 0x7FCA at MEAS_BLK, sample 4
        first = arms[0].records[0]
        self.assertEqual(channels[0].rate["carr_freq"], 0xFFFF_FFFF)
        self.assertEqual((first.cycles, first.phase), (cases_meas.WRAP_CYCLES, 0x7FC6))

        # Each channel meets a held wrap at its own index, and in all but the
        # word -3 the low half of theta + i w carries into a high half of i w
        # of all ones.
        carrying = []
        for channel, (word, number, phase) in zip(channels, cases_meas.WRAP_CHANNELS):
            arm = arms[number]
            theta = (channel.dyn["carr_phase"] + 8 * word * arm.block) & 0xFFFFFFFF
            self.assertEqual(theta, phase)
            self.assertTrue(cases_meas.held_wrap(word, theta), f"channel {channel.index}")
            step = (arm.sample * word) & 0xFFFFFFFF
            if step >> 16 == 0xFFFF and theta + (step & 0xFFFF) >= 1 << 16:
                carrying.append(word)
        self.assertEqual(len(carrying), len(cases_meas.WRAP_CHANNELS) - 1)
        self.assertNotIn(-3, carrying)
        self.assertLessEqual(min(carrying), -4000)
        self.assertEqual(len({number for _, number, _ in cases_meas.WRAP_CHANNELS}), len(arms))

    def test_future_start_records(self):
        case = cases_meas.meas_future_start()
        arms, _ = self.model_arms(case)
        reasons = {index: record.reason for index, record in arms[0].records.items()}
        self.assertEqual(reasons, {0: meas.REASON_NONE, 1: meas.REASON_NONE,
                                   2: meas.REASON_START, 3: meas.REASON_START})


if __name__ == "__main__":
    unittest.main()
