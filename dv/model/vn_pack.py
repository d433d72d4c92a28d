import numpy as np

# packed struct layouts of the package, first field most significant;
# a field is (name, element width, shape of its packed dimensions)
SIDE = [("sor", 1, ()), ("eor", 1, ()), ("commit", 1, ()), ("err", 1, ()),
        ("flush", 1, ()), ("leadin", 1, ()), ("nvalid", 4, ())]

LAYOUTS = {
    "grp": [("valid", 1, ()), ("first", 1, ()), ("last", 1, ()), ("err", 1, ()),
            ("count", 5, ()), ("samp", 13, (4, 16))],
    "rs": [("valid", 1, ())] + SIDE + [("samp", 13, (4, 8))],
    "mimo": [("valid", 1, ())] + SIDE + [("samp", 14, (4, 8))],
    "bfly": [("valid", 1, ())] + SIDE + [("sym", 14, (2, 4, 2))],
    "foe": [("valid", 1, ())] + SIDE + [("sym", 14, (2, 4, 2))],
    "bps": [("valid", 1, ())] + SIDE + [("sym", 16, (2, 4, 2)), ("phase", 16, (2, 4)),
                                        ("slip", 1, (2, 4))],
    "dec": [("valid", 1, ())] + SIDE + [("sym", 16, (2, 4, 2)), ("dec", 8, (2, 4)),
                                        ("slip", 1, (2, 4)), ("lock", 1, (2,))],
    "outq": [("sor", 1, ()), ("eor", 1, ()), ("err", 1, ()), ("nvalid", 4, ()),
             ("lock", 1, (2,)), ("slip", 1, (2, 4)), ("sym", 16, (2, 4, 2)), ("dec", 8, (2, 4))],
}

# fields that hold two's complement numbers
SIGNED = {"samp", "sym"}


def width(layout):
    return sum(element * int(np.prod(shape, dtype=np.int64)) for _, element, shape in layout)


def unpack_lines(lines, layout):
    total = width(layout)
    digits = (total + 7) // 8 * 2
    raw = b"".join(bytes.fromhex(line.strip().rjust(digits, "0")[-digits:]) for line in lines)
    bits = np.unpackbits(np.frombuffer(raw, dtype=np.uint8).reshape(len(lines), -1), axis=1)
    bits = bits[:, bits.shape[1] - total:]
    fields = {}
    position = 0
    for name, element, shape in layout:
        count = int(np.prod(shape, dtype=np.int64))
        chunk = bits[:, position:position + element * count].reshape(len(lines), count, element)
        weights = (1 << np.arange(element - 1, -1, -1)).astype(np.int64)
        values = chunk.astype(np.int64) @ weights
        if name in SIGNED:
            values = np.where(values >= (1 << (element - 1)), values - (1 << element), values)
        values = values[:, _field_index(shape)]
        fields[name] = values.reshape((len(lines),) + tuple(shape)) if shape else values[:, 0]
        position += element * count
    return fields


def _field_index(shape):
    # packed dimensions are declared [N-1:0], so the highest index is most significant, except the
    # re/im pair of a symbol struct, where re (index 0 here) is most significant.
    if not shape:
        return np.array([0])
    grid = np.indices(shape).reshape(len(shape), -1).T
    # storage position of each row-major element
    position = np.zeros(len(grid), dtype=np.int64)
    stride = 1
    for axis in range(len(shape) - 1, -1, -1):
        index = grid[:, axis]
        if axis == len(shape) - 1 and len(shape) == 3 and shape[-1] == 2:
            rank = index
        else:
            rank = shape[axis] - 1 - index
        position += rank * stride
        stride *= shape[axis]
    return position


def pack_fields(fields, layout):
    rows = len(next(iter(fields.values())))
    total = width(layout)
    bits = np.zeros((rows, total), dtype=np.uint8)
    position = 0
    for name, element, shape in layout:
        count = int(np.prod(shape, dtype=np.int64))
        values = np.asarray(fields[name], dtype=np.int64).reshape(rows, count)
        stored = np.empty_like(values)
        stored[:, _field_index(shape)] = values
        stored &= (1 << element) - 1
        shifts = np.arange(element - 1, -1, -1)
        chunk = (stored[:, :, None] >> shifts[None, None, :]) & 1
        bits[:, position:position + element * count] = chunk.reshape(rows, -1)
        position += element * count
    pad = (-total) % 8
    bits = np.concatenate([np.zeros((rows, pad), dtype=np.uint8), bits], axis=1)
    packed = np.packbits(bits, axis=1)
    digits = (total + 3) // 4
    return [row.tobytes().hex()[-digits:] for row in packed]
