import numpy as np

import vn_foe
import vn_model
import vn_resampler
import vn_twin

# settings that the twin takes from the record-start set only
FIXED_FIELDS = ("timing_closed", "timing_kp_shift", "timing_ki_shift", "timing_clamp", "bps_phases",
                "bps_window")


class FrequencyLoop:
    # the closed estimator of the twin, kept between calls so that a longer prefix of the same
    # butterfly output continues from where the previous call ended

    def __init__(self, blk, modulation, sets=None, commit_vidx=()):
        self.sets = list(sets or [blk])
        self.commits = {int(index): number + 1 for number, index in enumerate(commit_vidx)}
        self.reload = 0
        self.load(blk)
        self.modulation = modulation
        self.theta = 0.0
        self.deltas = []
        self.previous = np.zeros(2, dtype=complex)
        self.previous_kept = np.zeros(2, dtype=bool)
        self.sym = np.zeros((2, 0), dtype=complex)
        self.out = np.zeros((2, 0), dtype=complex)
        self.turn = np.zeros(0)

    def load(self, blk):
        self.freq = int(vn_resampler.vn_fixed.wrap(blk["foe_freq"], 32)) / 2.0**32
        self.gain = 2.0 ** -int(blk["foe_gain_shift"])
        self.closed = bool(blk["foe_closed"])

    def extend(self, sym):
        done = self.sym.shape[1]
        if sym.shape[1] < done or not np.array_equal(sym[:, :done], self.sym):
            raise ValueError("the butterfly output changed under the frequency loop")
        out = np.zeros((2, sym.shape[1] - done), dtype=complex)
        turn = np.zeros(out.shape[1])
        for n in range(done // 4, sym.shape[1] // 4):
            # a commit reloads the frequency and drops the corrections still in flight
            if n in self.commits:
                self.load(self.sets[self.commits[n]])
                self.reload = n
            elif n - vn_foe.DELAY >= self.reload:
                self.freq += self.deltas[n - vn_foe.DELAY]
            phase = self.theta + self.freq * np.arange(4)
            y = sym[:, 4 * n:4 * n + 4] * np.exp(-2j * np.pi * phase)[None, :]
            k = 4 * n - done
            out[:, k:k + 4] = y
            turn[k:k + 4] = 2 * np.pi * phase
            self.theta = (self.theta + 4 * self.freq) % 1.0

            # fourth power of the kept pairs, each scaled as norm16 scales it
            kept = vn_foe.kept_ring(np.abs(y) ** 2, self.modulation)
            before = np.concatenate([self.previous[:, None], y[:, :3]], axis=1)
            before_kept = np.concatenate([self.previous_kept[:, None], kept[:, :3]], axis=1)
            if n == 0:
                before_kept[:, 0] = False
            total = np.sum(np.where(kept & before_kept, vn_twin.normalized(y * np.conj(before)) ** 4, 0))
            self.previous, self.previous_kept = y[:, 3], kept[:, 3]
            delta = 0.0
            if self.closed and total != 0:
                delta = np.angle(total) / (2 * np.pi) / 4 * self.gain
            self.deltas.append(delta)
        self.sym = sym.copy()
        self.out = np.concatenate([self.out, out], axis=1)
        self.turn = np.concatenate([self.turn, turn])
        return self.out, self.turn


def carrier(loop, bfly_out, front, vectors, blk, mod):
    # derotation by the closed or fixed frequency and the unquantized phase search, with the
    # phase that each symbol lost
    sym = bfly_out.data["sym"][front:front + vectors]
    pol = (sym[..., 0] + 1j * sym[..., 1]).transpose(1, 0, 2).reshape(2, -1)
    derotated, turn = loop.extend(pol)
    z = np.zeros_like(derotated)
    phase = np.zeros(derotated.shape)
    for p in range(2):
        z[p], removed = vn_twin.phase_search(derotated[p], mod, blk, with_phase=True)
        phase[p] = turn + removed
    return {"z": z, "phase": phase}


class ChainTwin(vn_twin.Twin):
    # the twin of the whole chain: adaptation with the timing loop and the frequency estimator
    # closed or open, and commits that change the equalizer, adaptation and frequency settings

    def load(self, record):
        if record.commit_vidx and not any(int(blk["adapt_mode"]) for blk in record.blk_sets):
            raise ValueError("the twin runs commits only with adaptation")
        for blk in record.blk_sets[1:]:
            if blk["coef_load"]:
                raise ValueError("the twin runs no commit that loads coefficients")
            if any(blk[name] != record.blk_sets[0][name] for name in FIXED_FIELDS):
                raise ValueError("the twin runs no commit that changes the timing loop or the phase search")
        plain = vn_model.Record(record.data, record.rec_cfg, record.coef_init, record.blk_sets[:1],
                                record.host_coef[:1], error=record.error)
        super().load(plain)

    def adaptive(self, record, x, outputs, mod):
        blk = record.blk_sets[0]
        vin, count, data_vectors = vn_twin.record_vectors(x, outputs)
        for index in record.commit_vidx:
            if not 0 <= index < data_vectors:
                raise ValueError(f"commit vector {index} outside the data vectors 0..{data_vectors - 1}")
            vin.side["commit"][index] = 1
        ctx = record.context()
        mimo, bfly = vn_twin.TwinMimo(), vn_twin.TwinButterfly()
        mimo.regs = self.mimo * 2.0**30
        bfly.regs = np.stack([self.bfly.real, self.bfly.imag], axis=-1) * 2.0**30
        mimo_run = mimo.start(vin, ctx)
        bfly_run = bfly.start(mimo_run.out, ctx)
        loop = FrequencyLoop(blk, mod, record.blk_sets, record.commit_vidx)

        def prefix(bfly_out, positions, ctx):
            return carrier(loop, bfly_out, bfly_run.front, positions - bfly_run.front, blk, mod)

        vn_model.equalize(self.adapt, ctx, mimo_run, bfly_run, prefix)
        mimo_run.finish()
        out = bfly_run.finish()
        self.mimo = mimo.regs / 2.0**30
        self.bfly = (bfly.regs[..., 0] + 1j * bfly.regs[..., 1]) / 2.0**30
        data_symbols = (outputs + 1) // 2
        return carrier(loop, out, bfly_run.front, count, blk, mod)["z"][:, :data_symbols]
