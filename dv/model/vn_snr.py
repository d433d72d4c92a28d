import numpy as np

SEARCH = 64


def align(received, sent, start, stop):
    # the transmitted polarization and delay that best explain each output polarization, from
    # the magnitude of the cross-correlation over the measured symbols
    size = 1 << int(np.ceil(np.log2(max(received.shape[1], sent.shape[1]) + 2 * SEARCH)))
    delays = np.arange(-SEARCH, SEARCH + 1)
    spectra = [np.conj(np.fft.fft(row, size)) for row in sent]
    out = []
    for p in range(received.shape[0]):
        segment = np.zeros(size, dtype=complex)
        segment[start:stop] = received[p, start:stop]
        spectrum = np.fft.fft(segment)
        best = (-1.0, 0, 0)
        for q, conj_sent in enumerate(spectra):
            corr = np.abs(np.fft.ifft(spectrum * conj_sent))[delays % size]
            k = int(np.argmax(corr))
            if corr[k] > best[0]:
                best = (float(corr[k]), q, int(delays[k]))
        out.append(best)
    return out


def output_snr(received, sent, start, stop, alignment=None):
    # data-aided SNR in dB per output polarization over symbols start to stop, with the one
    # complex gain that fits best, so that a rotation by a quarter turn costs nothing
    alignment = alignment or align(received, sent, start, stop)
    figures = []
    for p, (_, q, delay) in enumerate(alignment):
        y = received[p, start:stop]
        s = sent[q, start - delay:stop - delay]
        gain = np.vdot(s, y) / np.vdot(s, s)
        noise = np.mean(np.abs(y - gain * s) ** 2)
        figures.append(float(10 * np.log10(np.mean(np.abs(gain * s) ** 2) / noise)))
    return figures, alignment


def block_snr(received, sent, block, alignment):
    # the same figure over consecutive blocks, to show where acquisition ends
    stop = received.shape[1] - SEARCH
    rows = []
    for start in range(SEARCH, stop - block + 1, block):
        rows.append(output_snr(received, sent, start, start + block, alignment)[0])
    return np.array(rows)
