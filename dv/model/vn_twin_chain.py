import numpy as np

import vn_model
import vn_twin

# settings that the twin takes from the record-start set only
FIXED_FIELDS = ("timing_closed", "timing_kp_shift", "timing_ki_shift", "timing_clamp", "bps_phases",
                "bps_window")


FrequencyLoop = vn_twin.FrequencyLoop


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
        if any(int(blk["adapt_mode"]) == 4 and int(blk["foe_mode"]) == 1 for blk in record.blk_sets):
            raise ValueError("the staged acquisition runs in the twin of vn_twin_acq")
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
