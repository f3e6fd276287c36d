# =============================================================================
# test_snr.py : prompt SNR of the model against the float correlator
# =============================================================================

import unittest

import numpy as np

from wbmodel import codes, floatcorr, program, signal, tlm

M7 = codes.LfsrCode(127, codes.LfsrConfig(0x60, 0x40, 0x7F, 0), codes.LfsrConfig(0, 0, 0, 0), 0)
TOLERANCE_DB = 1.0


def prompt_snr(satellite, setup, blocks, seed, memory=None):
    band = satellite.signal.band
    scenario = signal.Scenario(samples=8 * blocks, satellites=[satellite], seed=seed)
    levels = signal.generate(scenario)
    ram = {}
    for slot, chips in (memory or {}).items():
        for index, word in enumerate(codes.memory_code_words(chips)):
            ram[slot * codes.SLOT_WORDS + index] = word
    channel = program.initial_channel(setup, tlm.LARGE, scenario.intermediate_hz[band], ram)
    records, _ = tlm.run_channels(tlm.LARGE, [channel], levels, ram, blocks)
    prompt = tlm.LARGE.track_arms.index("p")

    # the first record holds a partial integration
    bounds = [8 * record.blk + record.offset for record in records]
    model = np.array([complex(tlm.signed24(record.values[2 * prompt]),
                              tlm.signed24(record.values[2 * prompt + 1])) for record in records[1:]])
    reference = floatcorr.prompt(levels[band], satellite, satellite.signal.pilot,
                                 scenario.intermediate_hz[band], bounds)
    signs = floatcorr.symbol_signs(satellite, satellite.signal.pilot, bounds)
    seconds = satellite.signal.length / satellite.chip_rate * setup.track_len
    return floatcorr.snr_db(model, signs), floatcorr.snr_db(reference, signs), seconds, len(model)


class PromptSnrTest(unittest.TestCase):

    def check(self, model_db, float_db, expected_db, dumps):
        self.assertGreaterEqual(dumps, 200)
        self.assertLess(abs(model_db - float_db), TOLERANCE_DB,
                        f"model {model_db:.2f} dB, float {float_db:.2f} dB")
        # two-bit samples cost about 0.55 dB against the textbook figure
        self.assertLess(abs(float_db - (expected_db - 0.55)), 1.0,
                        f"float {float_db:.2f} dB, textbook {expected_db:.2f} dB")

    def test_lfsr_code(self):
        for cn0, seed in ((50.0, 1), (56.0, 2)):
            sat = signal.Satellite(signal.custom_lfsr(M7, signal.BAND_L5, 10.23e6),
                                   doppler_hz=2345.6, code_phase=37.3, cn0_dbhz=cn0,
                                   carrier_phase=0.1)
            setup = program.ChannelSetup(0, sat, code=M7, el_spacing=2, vv_spacing=4)
            model_db, float_db, seconds, dumps = prompt_snr(sat, setup, 30000, seed)
            self.check(model_db, float_db, floatcorr.expected_snr_db(cn0, seconds), dumps)

    def test_memory_code_with_boc_and_secondary(self):
        chips = codes.memory_code(5, length=255)
        pilot = signal.Component(chips, boc=True, secondary=codes.SECONDARY["CS25"])
        kind = signal.SignalType("memory_boc", signal.BAND_L1, 2.046e6, 255, pilot)
        sat = signal.Satellite(kind, doppler_hz=-1800.0, code_phase=100.2, cn0_dbhz=53.0,
                               carrier_phase=0.7)
        setup = program.ChannelSetup(0, sat, track_slot=4, boc=True,
                                     secondary=codes.SECONDARY["CS25"], el_spacing=3, vv_spacing=6)
        model_db, float_db, seconds, dumps = prompt_snr(sat, setup, 150000, 3, memory={4: chips})
        self.check(model_db, float_db, floatcorr.expected_snr_db(53.0, seconds), dumps)


if __name__ == "__main__":
    unittest.main()
