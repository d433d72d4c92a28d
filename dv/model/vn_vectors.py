import numpy as np

SIDE_FIELDS = ("sor", "eor", "commit", "err", "flush", "leadin", "nvalid")


class Vectors:
    def __init__(self, count, **data):
        self.side = {name: np.zeros(count, dtype=np.int64) for name in SIDE_FIELDS}
        self.data = dict(data)

    def __len__(self):
        return len(self.side["sor"])

    def copy_side(self):
        return {name: value.copy() for name, value in self.side.items()}

    def data_mask(self):
        return (self.side["leadin"] == 0) & (self.side["flush"] == 0)


def lookahead_frame(side, lookahead):
    # arriving lead-in slots pass at once, and the arrivals of the sor vector and the next
    # lookahead - 1 vectors emit further lead-in slots
    count = len(side["sor"])
    incoming = int(np.sum(side["leadin"]))
    if incoming and not np.all(side["leadin"][:incoming] == 1):
        raise ValueError("lead-in slots must precede the record")
    front = min(count, incoming + lookahead)
    leaving = count - front
    out = {name: np.zeros(count, dtype=np.int64) for name in SIDE_FIELDS}
    out["leadin"][:front] = 1
    for name in SIDE_FIELDS:
        if name != "leadin":
            out[name][front:] = side[name][incoming:incoming + leaving]
    return out, incoming, front, leaving


def config_index(side, count_sets):
    # a vector carrying both sor and commit takes the commit
    marks = np.cumsum(side["commit"])
    return np.minimum(marks, count_sets - 1)
