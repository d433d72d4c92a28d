import numpy as np

import vn_aaf
import vn_fixed

BEAT_BYTES = 64
DESKEW_MAX = 64
DC_DELAY = 4
GAIN_DELAY = 6


def signed(value, width):
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def unpack(data, pack, adc_bits):
    data = bytes(data)
    bits = min(max(int(adc_bits), 6), 10)
    if pack == 0:
        bits = min(bits, 8)
        raw = np.frombuffer(data[:len(data) // 4 * 4], dtype=np.int8).astype(np.int64)
        mask = (0xFF << (8 - bits)) & 0xFF
        samples = ((raw & mask) - np.where(raw < 0, 256, 0)) << 4
        per_instant = 4
    else:
        raw = np.frombuffer(data[:len(data) // 8 * 8], dtype="<i2").astype(np.int64)
        word = raw >> 4
        mask = (0xFFF << (12 - bits)) & 0xFFF
        samples = vn_fixed.wrap(word & mask, 12)
        per_instant = 8
    samples = samples.reshape(-1, 4).T.copy()
    # an empty record still delivers one beat, with no bytes
    beats = max(1, -(-len(data) // BEAT_BYTES))
    counts = [min(BEAT_BYTES, len(data) - BEAT_BYTES * b) // per_instant for b in range(beats)]
    return samples, np.array(counts, dtype=np.int64)


def deskew(samples, deskew_bytes):
    shifts = [min(max(signed(value, 8), -DESKEW_MAX), DESKEW_MAX) for value in deskew_bytes]
    top = max(shifts)
    out = np.zeros_like(samples)
    length = samples.shape[1]
    for k in range(4):
        delay = top - shifts[k]
        if delay < length:
            out[k, delay:] = samples[k, :length - delay]
    return out


class IngestState:

    def __init__(self, cfg):
        self.dc = [signed(cfg["dc_preset"][k], 16) << 17 for k in range(4)]
        gain_presets = [int(cfg["gain_preset"][k]) & 0xFFFF for k in range(4)]
        if not cfg["gain_per_trib"]:
            gain_presets = [gain_presets[0]] * 4
        self.gain = [preset << 16 for preset in gain_presets]

    def estimates(self, cfg):
        dc = [vn_fixed.wrap(value >> 17, 16).item() & 0xFFFF for value in self.dc]
        gain = [(value >> 16) & 0xFFFF for value in self.gain]
        if not cfg["gain_per_trib"]:
            gain = [gain[0]] * 4
        return dc, gain


def loops(samples, counts, cfg):
    state = IngestState(cfg)
    out = np.zeros_like(samples)
    dc_on = bool(cfg["dc_enable"])
    gain_on = bool(cfg["gain_enable"])
    if not dc_on and not gain_on:
        out[:] = samples
        return out, state

    dc_step = 1 << (15 - int(cfg["dc_shift"]))
    gain_step = 1 << (15 - int(cfg["gain_shift"]))
    dc_update = dc_on and not cfg["dc_freeze"]
    gain_update = gain_on and not cfg["gain_freeze"]
    shared = not cfg["gain_per_trib"]
    target = int(cfg["gain_target"]) & 0xFFFF
    dc_low, dc_high = -(1 << 32), (1 << 32) - 1
    dc_history = [list(state.dc) for _ in range(DC_DELAY)]
    gain_history = [list(state.gain) for _ in range(GAIN_DELAY)]
    starts = np.concatenate([[0], np.cumsum(counts)])

    for group, count in enumerate(counts):
        count = int(count)
        lo, hi = starts[group], starts[group + 1]
        x = samples[:, lo:hi]

        # dc stage
        applied = np.array([value >> 21 for value in dc_history[0]]) if dc_on else np.zeros(4, np.int64)
        y = vn_fixed.sat(x - applied[:, None], 12)
        if dc_update:
            sums = x.sum(axis=1)
            for k in range(4):
                error = int(sums[k]) - count * int(applied[k])
                state.dc[k] = min(max(state.dc[k] + error * dc_step, dc_low), dc_high)
        dc_history = dc_history[1:] + [list(state.dc)]

        # gain stage
        if gain_on:
            gains = np.array([value >> 16 for value in gain_history[0]], dtype=np.int64)
            if shared:
                gains[:] = gains[0]
        else:
            gains = np.full(4, 4096, dtype=np.int64)
        out[:, lo:hi] = vn_fixed.sat(vn_fixed.round_shift(y * gains[:, None], 12), 12)
        if gain_update:
            magnitude = np.abs(y).sum(axis=1)
            if shared:
                total = int(magnitude.sum())
                error = int(vn_fixed.sat(4 * count * target - ((total * int(gains[0])) >> 12), 18))
                updated = min(max(state.gain[0] + error * gain_step, 0), (1 << 32) - 1)
                state.gain = [updated] * 4
            else:
                for k in range(4):
                    error = int(vn_fixed.sat(count * target - ((int(magnitude[k]) * int(gains[k])) >> 12), 18))
                    state.gain[k] = min(max(state.gain[k] + error * gain_step, 0), (1 << 32) - 1)
        gain_history = gain_history[1:] + [list(state.gain)]
    return out, state


def process(data, cfg, error=False, antialias=True):
    # an error beat closes the record with an empty group
    samples, counts = unpack(data, int(cfg["pack"]), cfg["adc_bits"])
    if error:
        counts = np.concatenate([counts, [0]]) if len(data) else np.array([0], dtype=np.int64)
    aligned = deskew(samples, cfg["deskew"])
    out, state = loops(aligned, counts, cfg)
    dc_est, gain_est = state.estimates(cfg)
    result = {"samples": out, "counts": counts, "dc_est": dc_est, "gain_est": gain_est, "error": bool(error)}
    return vn_aaf.process(result, cfg["ratio"]) if antialias else result
