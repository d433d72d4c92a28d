import argparse
import concurrent.futures
import functools
import json
import sys

import numpy as np

TAPS, CENTER = 15, 7

# least-squares fractional delays: the band in cycles per sample (the signal's edge is 0.275 at 2
# samples per symbol and a roll-off of 0.1), a small weight above it so that the taps stay bounded
# near a whole sample, and the table's step in samples
BAND = 0.3
GRID = 512
STOP_WEIGHT = 1e-3
DELAY_STEPS = 64

# symbols of the generated records of the accuracy study
STUDY_SYMBOLS = 14_000

# stage 0 settings, which a block-class set can override (alias_eye in squared level units)
DEFAULTS = {
    "cal": 0,
    "cal_hold": 0,
    "alias_zero": 1,
    "alias_eye": 0.5,
    "cal_block_log2": 10,
    "cal_blocks": 2,
    "cal_tone_min": 0.002,
    "cal_iq_log2": 7,
    "cal_iq_blocks": 8,
    "cal_iq_shift": 1,
    "alias_skew": 0.2,
}


@functools.lru_cache(maxsize=None)
def table_entry(step):
    omega = 2 * np.pi * np.linspace(0.0, 0.5, GRID)
    lags = np.arange(TAPS) - CENTER
    weight = np.where(omega <= 2 * np.pi * BAND, 1.0, STOP_WEIGHT)
    basis = np.exp(-1j * omega[:, None] * lags[None, :])
    target = np.exp(-1j * omega * step / DELAY_STEPS)
    rows = np.concatenate([weight[:, None] * basis.real, weight[:, None] * basis.imag])
    rhs = np.concatenate([weight * target.real, weight * target.imag])
    taps, *_ = np.linalg.lstsq(rows, rhs, rcond=None)
    return taps


def fractional_delay(delay):
    # taps that delay a tributary by delay samples, out[n] = sum of taps[k] x[n - k + CENTER]
    return table_entry(int(np.round(delay * DELAY_STEPS))).copy()


def first_stage(skew, cross, gain):
    # first-stage coefficients (output times 4 plus input, then taps) of both polarizations: I
    # and Q delayed by plus and minus half of the I-Q skew in symbols, which is the skew itself
    # in samples, Q scaled by the gain factor, and c times the deskewed I taken from Q
    mimo = np.zeros((16, TAPS))
    for pol in range(2):
        i, q = 2 * pol, 2 * pol + 1
        deskewed = fractional_delay(skew[pol])
        mimo[4 * i + i] = deskewed
        mimo[4 * q + q] = gain[pol] * fractional_delay(-skew[pol])
        mimo[4 * q + i] = -cross[pol] * deskewed
    return mimo


def channel_inverse(channel):
    # skew, cross and gain factors that undo a channel's I-Q skew and imbalance exactly; the
    # generator applies the phase error ahead of the skew and splits the gain between I and Q
    skew = [float(channel["skew"][2 * pol] - channel["skew"][2 * pol + 1]) for pol in range(2)]
    phase = np.deg2rad(np.asarray(channel["iq_phase_deg"], dtype=float))
    ratio = 10 ** (np.asarray(channel["iq_gain_db"], dtype=float) / 20)
    return skew, list(np.tan(phase)), list(ratio / np.cos(phase))


def vector_tones(x):
    # per vector, the baud-rate tone of every tributary (the diagonal of the timing tone matrix);
    # imported here because the timing twin imports the acquisition draws, which import this file
    import vn_twin_timing

    entries, _ = vn_twin_timing.tones(x, np.zeros((4, 3)))
    return entries[:4].T


def wrapped(value):
    return (value + 0.5) % 1.0 - 0.5


def read_skew(tones, power, start, s):
    # I-Q tone product of every block from the vector at which stage 0 is entered, summed over the
    # block limit; returns the skew per polarization, the vector after the last block and the
    # weak-tone flags, which load zero skew
    size = 1 << int(s["cal_block_log2"])
    total = np.zeros(2, dtype=complex)
    scale = np.zeros(2)
    end = start
    for block in range(int(s["cal_blocks"])):
        lo, hi = start + block * size, start + (block + 1) * size
        if hi > len(tones):
            break
        part = tones[lo:hi].sum(axis=0)
        total += part[0::2] * np.conj(part[1::2])
        scale += power[lo:hi].sum(axis=0).reshape(2, 2).prod(axis=1)
        end = hi
    strength = np.abs(total) / np.maximum(scale, 1e-30)
    weak = strength < float(s["cal_tone_min"])
    skew = np.where(weak, 0.0, np.angle(total) / (2 * np.pi))
    return [float(value) for value in skew], end, [bool(flag) for flag in weak], strength


def alias_schedule(skew, margin):
    # a read skew past the margin has a second candidate a symbol away; the combinations of flipped
    # polarizations in the order they are tried, the one nearest half a symbol flipping first
    candidates = [pol for pol in range(2) if abs(skew[pol]) > margin]
    candidates.sort(key=lambda pol: abs(0.5 - abs(skew[pol])))
    return [()] + [(pol,) for pol in candidates] + ([tuple(candidates)] if len(candidates) == 2 else [])


def outputs(x, mimo, lo, hi, origin=0):
    # first-stage output of vectors lo to hi, without the factor of two of the block's scaling;
    # vector 0 starts at sample origin of x
    samples = x[:, origin + 8 * lo - CENTER:origin + 8 * hi + CENTER]
    window = np.lib.stride_tricks.sliding_window_view(samples, TAPS, axis=1)
    return np.einsum("itj,oij->ot", window, mimo.reshape(4, 4, TAPS)[:, :, ::-1])


def balance(x, skew, start, s, cross=None, gain=None, origin=0):
    # zero-lag nudges of the cross and gain factors over the first stage's own output, one per
    # block, each step a power of two of the block's I power so that no divide is needed
    size = 1 << int(s["cal_iq_log2"])
    cross = [0.0, 0.0] if cross is None else list(cross)
    gain = [1.0, 1.0] if gain is None else list(gain)
    for block in range(int(s["cal_iq_blocks"])):
        lo, hi = start + block * size, start + (block + 1) * size
        if origin + 8 * hi + CENTER > x.shape[1]:
            break
        y = outputs(x, first_stage(skew, cross, gain), lo, hi, origin)
        for pol in range(2):
            i, q = y[2 * pol], y[2 * pol + 1]
            power = np.mean(i * i)
            if power <= 0:
                continue
            step = 2.0 ** -(int(s["cal_iq_shift"]) + np.round(np.log2(power)))
            cross[pol] += step * np.mean(i * q)
            gain[pol] -= step * 0.5 * (np.mean(q * q) - power)
    return cross, gain, start + int(s["cal_iq_blocks"]) * size


def tap_readout(mimo):
    # skew, cross and gain factors of both polarizations as read back from first-stage taps: the
    # in-band group delays of the I and Q diagonal filters, and the cross and Q filters against I
    omega = 2 * np.pi * np.linspace(0.01, 0.25, 32)
    basis = np.exp(-1j * omega[:, None] * (np.arange(TAPS) - CENTER)[None, :])
    skew, cross, gain = [], [], []
    for pol in range(2):
        i, q = 2 * pol, 2 * pol + 1
        h_ii, h_qq, h_qi = (basis @ mimo[4 * i + i], basis @ mimo[4 * q + q], basis @ mimo[4 * q + i])
        delay_i = -np.polyfit(omega, np.unwrap(np.angle(h_ii)), 1)[0]
        delay_q = -np.polyfit(omega, np.unwrap(np.angle(h_qq)), 1)[0]
        skew.append(float(delay_i - delay_q) / 2)
        cross.append(float(-np.real(np.vdot(h_ii, h_qi)) / np.vdot(h_ii, h_ii).real))
        gain.append(float(np.sqrt(np.vdot(h_qq, h_qq).real / np.vdot(h_ii, h_ii).real)))
    return skew, cross, gain


def study_channel(seed):
    # channel of an acquisition draw without the clock offset, which the timing loop takes out
    import vn_targets

    channel = dict(vn_targets.random_case(seed)["records"][0]["channel"])
    channel.update(ppm=0.0, timing_offset=0.0, symbols=STUDY_SYMBOLS, seed=7000 + seed)
    return channel


def study(seed, settings=None):
    # stage 0 on a draw's channel taken straight from the generator: the read skew against the
    # channel's, the same read with the imbalance removed, and the imbalance step from the
    # candidate nearest the channel's skew against the exact inverse
    import vn_channel

    s = dict(DEFAULTS)
    s.update(settings or {})
    channel = study_channel(seed)
    reads = []
    for impaired in (True, False):
        record = dict(channel) if impaired else dict(channel, iq_gain_db=[0.0, 0.0], iq_phase_deg=[0.0, 0.0])
        x = np.pad(vn_channel.generate(record)["codes"].T.astype(float), ((0, 0), (CENTER + 1, CENTER + 1)))
        samples = x[:, CENTER + 1:CENTER + 1 + 8 * ((x.shape[1] - 2 * CENTER - 2) // 8)]
        tones = vector_tones(samples)
        power = (samples.reshape(4, -1, 8) ** 2).sum(axis=2).T
        skew, end, weak, strength = read_skew(tones, power, 0, s)
        reads.append((skew, weak, strength))
        if impaired:
            signal = x
    true_skew, true_cross, true_gain = channel_inverse(channel)
    candidate = [value + np.round(true - value) for value, true in zip(reads[0][0], true_skew)]
    cross, gain, _ = balance(signal, candidate, end + 1, s)
    readout = tap_readout(first_stage(candidate, cross, gain))
    return {"seed": seed, "modulation": channel["modulation"], "dgd": channel["dgd"],
            "skew_true": true_skew, "skew_read": reads[0][0], "skew_clean": reads[1][0], "weak": reads[0][1],
            "strength": [float(value) for value in reads[0][2]],
            "cross_true": true_cross, "cross": cross, "gain_true": true_gain, "gain": gain, "readout": readout}


def main(argv=None):
    parser = argparse.ArgumentParser(prog="vn_twin_cal.py")
    parser.add_argument("--cases", type=int, default=20)
    parser.add_argument("--first", type=int, default=0)
    parser.add_argument("--jobs", type=int, default=1)
    parser.add_argument("--settings", default="{}", help="JSON object of stage-0 settings that replace the defaults")
    args = parser.parse_args(argv)
    settings = json.loads(args.settings)
    seeds = range(args.first, args.first + args.cases)
    with concurrent.futures.ProcessPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        results = list(pool.map(study, seeds, [settings] * len(seeds)))
    rows = {"read": [], "imbalance": [], "cross": [], "gain": [], "readout": []}
    for item in results:
        for pol in range(2):
            read = wrapped(item["skew_read"][pol] - item["skew_true"][pol])
            rows["read"].append(read)
            rows["imbalance"].append(wrapped(item["skew_read"][pol] - item["skew_clean"][pol]))
            rows["cross"].append(item["cross"][pol] - item["cross_true"][pol])
            rows["gain"].append(item["gain"][pol] / item["gain_true"][pol] - 1)
            rows["readout"].append(item["readout"][0][pol] - (item["skew_read"][pol]
                                                             + np.round(item["skew_true"][pol] - item["skew_read"][pol])))
        print("case {}: {} dgd {:.2f}, skew X {:+.3f} Y {:+.3f}, read {:+.3f} {:+.3f}, strength {:.4f} {:.4f}, "
              "cross {:+.3f} {:+.3f} against {:+.3f} {:+.3f}, gain {:.3f} {:.3f} against {:.3f} {:.3f}".format(
                  item["seed"], item["modulation"], item["dgd"], *item["skew_true"], *item["skew_read"],
                  *item["strength"], *item["cross"], *item["cross_true"], *item["gain"], *item["gain_true"]))
    names = {"read": "read skew error, symbol", "imbalance": "read skew moved by the imbalance, symbol",
             "cross": "cross factor error", "gain": "gain factor error, relative",
             "readout": "tap readout of the loaded skew against it, symbol"}
    for key, values in rows.items():
        values = np.abs(np.asarray(values))
        print(f"{names[key]}: largest {values.max():.4f}, rms {np.sqrt(np.mean(values ** 2)):.4f} "
              f"over {len(values)} polarizations")
    return 0


if __name__ == "__main__":
    sys.exit(main())
