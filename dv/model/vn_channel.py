import numpy as np

import vn_const
import vn_prbs

DEFAULTS = {
    "modulation": "qpsk",
    "symbols": 4096,
    "sps": 2.0,
    "pulse": "rrc",
    "rolloff": 0.1,
    "span": 32,
    "prbs_x": "prbs15",
    "prbs_y": "prbs15",
    "prbs_seed_x": None,
    "prbs_seed_y": None,
    "hypothesis": 0,
    "timing_offset": 0.0,
    "skew": [0.0, 0.0, 0.0, 0.0],
    "iq_gain_db": [0.0, 0.0],
    "iq_phase_deg": [0.0, 0.0],
    "pol_theta": 0.0,
    "pol_phi": 0.0,
    "pol_theta_out": 0.0,
    "pol_phi_out": 0.0,
    "dgd": 0.0,
    "freq_offset": 0.0,
    "linewidth": 0.0,
    "phase": 0.0,
    "phase_steps": [],
    "snr_db": None,
    "dc_offset": [0.0, 0.0, 0.0, 0.0],
    "ppm": 0.0,
    "adc_bits": 8,
    "adc_rms": None,
    "pack": 8,
    "seed": 1,
    "samples": None,
}


def settings(overrides=None):
    merged = dict(DEFAULTS)
    for key, value in (overrides or {}).items():
        if key not in DEFAULTS:
            raise KeyError(f"unknown channel setting {key}")
        merged[key] = value
    return merged


def pulse(times, shape, rolloff):
    t = np.asarray(times, dtype=float)
    beta = float(rolloff)
    if shape == "rc":
        denominator = 1.0 - (2.0 * beta * t) ** 2
        edge = np.abs(denominator) < 1e-9
        safe = np.where(edge, 1.0, denominator)
        value = np.sinc(t) * np.cos(np.pi * beta * t) / safe
        if beta > 0:
            value = np.where(edge, np.pi / 4.0 * np.sinc(1.0 / (2.0 * beta)), value)
        return value
    if shape == "line":
        # symbols joined by straight lines, the roll-off unused
        return np.maximum(0.0, 1.0 - np.abs(t))
    if shape != "rrc":
        raise ValueError(f"unknown pulse {shape}")
    if beta == 0:
        return np.sinc(t)
    four_bt = 4.0 * beta * t
    center = np.abs(t) < 1e-9
    edge = np.abs(np.abs(four_bt) - 1.0) < 1e-9
    safe_t = np.where(center | edge, 0.123, t)
    numerator = (np.sin(np.pi * safe_t * (1 - beta))
                 + four_bt * np.cos(np.pi * safe_t * (1 + beta)))
    value = numerator / (np.pi * safe_t * (1 - (4.0 * beta * safe_t) ** 2))
    value = np.where(center, 1.0 - beta + 4.0 * beta / np.pi, value)
    edge_value = beta / np.sqrt(2.0) * (
        (1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
        + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
    return np.where(edge, edge_value, value)


def jones(theta, phi):
    c = np.cos(theta)
    s = np.sin(theta)
    e = np.exp(1j * phi)
    return np.array([[c, -s * np.conj(e)], [s * e, c]], dtype=complex)


def transmit_symbols(cfg, rng):
    count = int(cfg["symbols"])
    per_symbol = vn_const.bits_per_symbol(cfg["modulation"])
    bits = []
    levels = []
    for key in ("x", "y"):
        poly = cfg["prbs_" + key]
        seed = cfg["prbs_seed_" + key]
        if seed is None:
            state = vn_prbs.state_from_seed(poly, int(rng.integers(0, 2**31)))
        else:
            state = [(int(seed) >> k) & 1 for k in range(vn_prbs.POLYNOMIALS[vn_prbs.poly_name(poly)][0])]
        stream = vn_prbs.prbs_bits(poly, count * per_symbol, state)
        i_level, q_level = vn_const.map_bits(stream, cfg["modulation"])
        bits.append(stream)
        levels.append(i_level + 1j * q_level)
    symbols = np.array(levels) / np.sqrt(vn_const.mean_energy(cfg["modulation"]))
    return np.array(bits), symbols


def hypothesis_transform(symbols, hypothesis):
    # inverse of the checker's hypothesis, so that hypothesis recovers the PRBS
    rotation = hypothesis & 3
    conjugate = (hypothesis >> 2) & 1
    swap = (hypothesis >> 3) & 1
    out = np.empty_like(symbols)
    for pol in range(2):
        value = symbols[pol] * (1j ** (-rotation))
        if conjugate:
            value = np.conj(value)
        out[pol ^ swap] = value
    return out


def pulse_table(shape, rolloff, span, steps=4096):
    grid = np.arange(-(span // 2 + 1) * steps, (span // 2 + 2) * steps + 1) / steps
    return pulse(grid, shape, rolloff), (span // 2 + 1) * steps, steps


def shaped(symbols, times, table):
    # pulse table of 4096 points per symbol, linearly interpolated
    values, origin, steps = table
    count = symbols.shape[-1]
    half = origin // steps - 1
    offsets = np.arange(-half, half + 1)
    out = np.zeros((symbols.shape[0], len(times)), dtype=complex)
    chunk = 1 << 15
    for start in range(0, len(times), chunk):
        t = times[start:start + chunk]
        base = np.floor(t).astype(np.int64)
        position = (t - base) * steps
        whole = np.floor(position).astype(np.int64)
        fraction = position - whole
        index = base[:, None] + offsets[None, :]
        slot = origin + whole[:, None] - offsets[None, :] * steps
        weight = values[slot] + fraction[:, None] * (values[slot + 1] - values[slot])
        weight[(index < 0) | (index >= count)] = 0.0
        index = np.clip(index, 0, count - 1)
        for row in range(symbols.shape[0]):
            out[row, start:start + chunk] = np.einsum("ij,ij->i", symbols[row][index], weight)
    return out


def generate(overrides=None):
    cfg = settings(overrides)
    rng = np.random.default_rng(int(cfg["seed"]))
    bits, symbols = transmit_symbols(cfg, rng)
    sent = hypothesis_transform(symbols, int(cfg["hypothesis"]))

    # sample instants
    ratio = float(cfg["sps"])
    clock = 1.0 + float(cfg["ppm"]) * 1e-6
    count = int(np.floor(int(cfg["symbols"]) * ratio * clock))
    times = np.arange(count) / (ratio * clock) + float(cfg["timing_offset"])

    # polarization, DGD and carrier
    inner = jones(cfg["pol_theta"], cfg["pol_phi"])
    outer = jones(cfg["pol_theta_out"], cfg["pol_phi_out"])
    launched = inner @ sent
    half_dgd = 0.5 * float(cfg["dgd"])
    phase_step = 2 * np.pi * float(cfg["linewidth"]) / (ratio * clock)
    walk = np.cumsum(rng.normal(0.0, np.sqrt(phase_step), count)) if phase_step > 0 else 0.0
    table = pulse_table(cfg["pulse"], cfg["rolloff"], int(cfg["span"]))
    cache = {}

    def field_at(offset):
        if offset not in cache:
            cache[offset] = shaped(launched, times + offset, table)
        return cache[offset]

    trib = np.zeros((4, count))
    for k in range(4):
        pol = k // 2
        t = times + float(cfg["skew"][k])
        slow = field_at(float(cfg["skew"][k]) - half_dgd)[0]
        fast = field_at(float(cfg["skew"][k]) + half_dgd)[1]
        field = outer[pol, 0] * slow + outer[pol, 1] * fast
        carrier = 2 * np.pi * float(cfg["freq_offset"]) * t + float(cfg["phase"]) + walk
        for when, size in cfg["phase_steps"]:
            carrier = carrier + np.where(t >= float(when), float(size), 0.0)
        field = field * np.exp(1j * carrier)
        if k % 2 == 0:
            trib[k] = field.real
        else:
            # phase imbalance leaks I into Q
            skew_angle = np.deg2rad(float(cfg["iq_phase_deg"][pol]))
            trib[k] = field.imag * np.cos(skew_angle) + field.real * np.sin(skew_angle)
    # gain imbalance split evenly between I and Q
    for pol in range(2):
        ratio_db = float(cfg["iq_gain_db"][pol])
        trib[2 * pol] *= 10 ** (ratio_db / 40)
        trib[2 * pol + 1] *= 10 ** (-ratio_db / 40)

    # receiver noise at the ADC rate, Es/N0 per polarization
    noise_var = 0.0
    if cfg["snr_db"] is not None:
        noise_var = ratio * clock / 10 ** (float(cfg["snr_db"]) / 10) / 2
        trib += rng.normal(0.0, np.sqrt(noise_var), trib.shape)

    # quantization
    adc_bits = min(max(int(cfg["adc_bits"]), 6), 8 if int(cfg["pack"]) == 8 else 10)
    top = 1 << (adc_bits - 1)
    if cfg["adc_rms"] is None:
        # constellation unit at half the level unit A in 12-bit samples, A after the first stage
        unit = vn_const.LEVEL_UNIT[vn_const.mod_name(cfg["modulation"])] / 2 / (1 << (12 - adc_bits))
        scale = unit * np.sqrt(vn_const.mean_energy(cfg["modulation"]))
    else:
        scale = float(cfg["adc_rms"]) * top / np.sqrt(0.5 + noise_var)
    offset = np.asarray(cfg["dc_offset"], dtype=float)[:, None] * top
    codes = np.clip(np.round(trib * scale + offset), -top, top - 1).astype(np.int64)

    # a record cut short of its last samples, as a capture of any length ends
    if cfg["samples"] is not None:
        if not 0 < int(cfg["samples"]) <= count:
            raise ValueError(f"samples {cfg['samples']} beyond the {count} of {cfg['symbols']} symbols")
        codes = codes[:, :int(cfg["samples"])]

    return {
        "settings": cfg,
        "codes": codes.T.copy(),
        "bits": bits,
        "symbols": symbols,
        "sent": sent,
        "scale": scale,
        "adc_bits": adc_bits,
    }


def pack_record(codes, adc_bits, pack):
    codes = np.asarray(codes, dtype=np.int64)
    if pack == 8:
        return ((codes << (8 - adc_bits)) & 0xFF).astype(np.uint8).reshape(-1).tobytes()
    if pack == 16:
        words = ((codes << (16 - adc_bits)) & 0xFFFF).astype("<u2")
        return words.reshape(-1).tobytes()
    raise ValueError(f"unknown packing {pack}")


def unpack_record(data, adc_bits, pack):
    raw = np.frombuffer(bytes(data), dtype=np.int8 if pack == 8 else "<i2").astype(np.int64)
    usable = len(raw) // 4 * 4
    return (raw[:usable] >> ((8 if pack == 8 else 16) - adc_bits)).reshape(-1, 4)


def write_hex(path, data, beat_bytes=64):
    data = bytes(data)
    with open(path, "w") as handle:
        for start in range(0, len(data), beat_bytes):
            beat = data[start:start + beat_bytes].ljust(beat_bytes, b"\0")
            handle.write(beat[::-1].hex() + "\n")


def read_hex(path, length=None, beat_bytes=64):
    out = bytearray()
    with open(path) as handle:
        for line in handle:
            line = line.strip()
            if not line or line.startswith("//"):
                continue
            out += bytes.fromhex(line.rjust(2 * beat_bytes, "0"))[::-1]
    return bytes(out if length is None else out[:length])
