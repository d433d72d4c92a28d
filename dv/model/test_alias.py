import os
import unittest

import numpy as np

import vn_channel
import vn_config
import vn_ingest
import vn_resampler

# 64-QAM at 8 samples per symbol, receiver noise white across the ADC band
CHANNEL = {"modulation": "qam64", "sps": 8.0, "symbols": 8192, "snr_db": 24, "pulse": "rrc",
           "rolloff": 0.2, "adc_bits": 10, "pack": 16, "seed": 11}

# VN_AAF_BYPASS=1 runs the measurement on a front end without the filter, which must fail it
BYPASS = os.environ.get("VN_AAF_BYPASS", "0") == "1"


def front_end(channel, antialias):
    generated = vn_channel.generate(channel)
    data = vn_channel.pack_record(generated["codes"], generated["adc_bits"], int(channel["pack"]))
    rec = vn_config.rec_settings({"sps": channel["sps"], "modulation": channel["modulation"],
                                  "adc_bits": generated["adc_bits"], "pack": int(channel["pack"])})
    ingest = vn_ingest.process(data, rec, antialias=antialias)
    vectors = vn_resampler.process(ingest["samples"], rec["ratio"])
    data_vectors = vectors.side["flush"] == 0
    samples = vectors.data["samp"][data_vectors].transpose(1, 0, 2).reshape(4, -1)
    return samples.astype(float)


def in_band_snr(channel, antialias, skip=256):
    # signal power over the noise in a band as wide as the symbol rate, which is how the channel
    # sets its SNR, with the noise taken against the noiseless run of the same record
    clean = front_end(dict(channel, snr_db=None), antialias)
    noisy = front_end(channel, antialias)
    signal = (clean[0::2] + 1j * clean[1::2])[:, skip:-skip]
    noise = (noisy[0::2] + 1j * noisy[1::2])[:, skip:-skip] - signal
    count = signal.shape[1]
    band = np.abs(np.fft.fftfreq(count)) <= 0.25
    spectrum = np.fft.fft(noise, axis=1)
    noise_power = np.sum(np.abs(spectrum[:, band]) ** 2, axis=1) / count**2
    signal_power = np.mean(np.abs(signal) ** 2, axis=1)
    return 10 * np.log10(signal_power / noise_power)


class AliasTest(unittest.TestCase):
    def test_in_band_snr_after_resampling(self):
        figures = in_band_snr(CHANNEL, antialias=not BYPASS)
        print(f"\nin-band SNR at 8 samples per symbol, filter {'bypassed' if BYPASS else 'on'}: "
              f"X {figures[0]:.2f} dB, Y {figures[1]:.2f} dB, channel {CHANNEL['snr_db']} dB")
        for value in figures:
            self.assertAlmostEqual(value, CHANNEL["snr_db"], delta=1.0)

    def test_noise_folds_without_filter(self):
        # decimation by 4 folds four noise bands onto the signal band, 6.02 dB
        figures = in_band_snr(CHANNEL, antialias=False)
        for value in figures:
            self.assertAlmostEqual(value, CHANNEL["snr_db"] - 10 * np.log10(4), delta=0.5)


if __name__ == "__main__":
    unittest.main()
