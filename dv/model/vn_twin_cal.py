import functools

import numpy as np

TAPS, CENTER = 15, 7

# least-squares fractional delays: the band in cycles per sample (the signal's edge is 0.275 at 2
# samples per symbol and a roll-off of 0.1), a small weight above it so that the taps stay bounded
# near a whole sample, and the table's step in samples
BAND = 0.3
GRID = 512
STOP_WEIGHT = 1e-3
DELAY_STEPS = 64

# stage 0 settings, which a block-class set can override
DEFAULTS = {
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
