"""Reference samples and intra prediction, written from the Decoding process."""

import numpy as np

PLANAR, DC, HOR, VER = 0, 1, 10, 26
ANGLES = [32, 26, 21, 17, 13, 9, 5, 2, 0, -2, -5, -9, -13, -17, -21, -26,
          -32, -26, -21, -17, -13, -9, -5, -2, 0, 2, 5, 9, 13, 17, 21, 26, 32]
INVERSE_ANGLES = {-2: -4096, -5: -1638, -9: -910, -13: -630, -17: -482, -21: -390,
                  -26: -315, -32: -256}


def substitute(size, depth, corner, above, left, corner_ok, above_ok, left_ok):
    """Substitute unavailable samples. above_ok and left_ok hold one flag per sample."""
    order = [("left", y) for y in range(2 * size - 1, -1, -1)] + [("corner", 0)]
    order += [("above", x) for x in range(2 * size)]
    values = {"left": list(left[:2 * size]), "above": list(above[:2 * size]), "corner": [corner]}
    ok = {"left": list(left_ok[:2 * size]), "above": list(above_ok[:2 * size]),
          "corner": [corner_ok]}
    if not any(ok[side][index] for side, index in order):
        middle = 1 << (depth - 1)
        return middle, [middle] * (2 * size), [middle] * (2 * size)
    out = {"left": [0] * (2 * size), "above": [0] * (2 * size), "corner": [0]}
    previous = None
    for side, index in order:
        if ok[side][index]:
            value = values[side][index]
        elif previous is None:
            value = next(values[s][i] for s, i in order if ok[s][i])
        else:
            value = previous
        out[side][index] = value
        previous = value
    return out["corner"][0], out["above"], out["left"]


def smoothing_applies(size, chroma, mip, mode):
    if chroma or mip or mode == DC or size == 4:
        return False
    distance = min(abs(mode - VER), abs(mode - HOR))
    return distance > (7 if size == 8 else 1)


def smooth(size, corner, above, left):
    last = 2 * size - 1
    new_corner = (left[0] + 2 * corner + above[0] + 2) >> 2
    new_above = list(above)
    new_left = list(left)
    for i in range(last):
        before_above = corner if i == 0 else above[i - 1]
        before_left = corner if i == 0 else left[i - 1]
        new_above[i] = (before_above + 2 * above[i] + above[i + 1] + 2) >> 2
        new_left[i] = (before_left + 2 * left[i] + left[i + 1] + 2) >> 2
    return new_corner, new_above, new_left


def predict(size, depth, chroma, mode, corner, above, left):
    """Planar, DC or angular prediction from substituted (and smoothed) references."""
    n = size.bit_length() - 1
    top = (1 << depth) - 1
    pred = np.zeros((size, size), dtype=np.int64)
    if mode == DC:
        dc = (sum(above[:size]) + sum(left[:size]) + size) >> (n + 1)
        pred[:, :] = dc
        if not chroma:
            pred[0, 0] = (left[0] + 2 * dc + above[0] + 2) >> 2
            for x in range(1, size):
                pred[0, x] = (above[x] + 3 * dc + 2) >> 2
            for y in range(1, size):
                pred[y, 0] = (left[y] + 3 * dc + 2) >> 2
        return pred
    if mode == PLANAR:
        for y in range(size):
            for x in range(size):
                pred[y, x] = ((size - 1 - x) * left[y] + (x + 1) * above[size]
                              + (size - 1 - y) * above[x] + (y + 1) * left[size] + size) >> (n + 1)
        return pred
    angle = ANGLES[mode - 2]
    vertical = mode >= 18
    main = [corner] + list(above if vertical else left)
    side = [corner] + list(left if vertical else above)
    ref = {i: main[i] for i in range(2 * size + 1)}
    if angle < 0 and (size * angle) >> 5 < -1:
        for i in range((size * angle) >> 5, 0):
            ref[i] = side[(i * INVERSE_ANGLES[angle] + 128) >> 8]
    for j in range(size):
        t = (j + 1) * angle
        k, f = t >> 5, t & 31
        for i in range(size):
            value = ((32 - f) * ref[i + k + 1] + f * ref[i + k + 2] + 16) >> 5 if f else ref[i + k + 1]
            if vertical:
                pred[j, i] = value
            else:
                pred[i, j] = value
    return pred


def edge_filters(pred, size, depth, chroma, mode, corner, above, left):
    """Boundary filters of the pure horizontal and vertical modes, on unsmoothed references."""
    top = (1 << depth) - 1
    if chroma:
        return pred
    if mode == VER:
        for y in range(size):
            pred[y, 0] = min(top, max(0, above[0] + ((left[y] - corner) >> 1)))
    if mode == HOR:
        for x in range(size):
            pred[0, x] = min(top, max(0, left[0] + ((above[x] - corner) >> 1)))
    return pred


def predict_block(size, depth, chroma, mode, corner, above, left, corner_ok, above_ok, left_ok):
    plain = substitute(size, depth, corner, above, left, corner_ok, above_ok, left_ok)
    used = plain
    if smoothing_applies(size, chroma, False, mode):
        used = smooth(size, *plain)
    pred = predict(size, depth, chroma, mode, *used)
    return edge_filters(pred, size, depth, chroma, mode, *plain)


# MIP

MIP_CLASSES = {4: (4, 4, 16, 0), 8: (8, 4, 8, 1024), 16: (8, 8, 6, 2048)}


def mip_matrices(size):
    return MIP_CLASSES[size][2]


def mip_predict(size, depth, transpose, matrix, above, left, table):
    """MIP prediction from substituted, unsmoothed references and the 5,120-byte table."""
    inputs, reduced, _, offset = MIP_CLASSES[size]
    half = inputs // 2
    group = size // half
    shift = group.bit_length() - 1
    top = [(sum(above[i * group:(i + 1) * group]) + group // 2) >> shift for i in range(half)]
    side = [(sum(left[i * group:(i + 1) * group]) + group // 2) >> shift for i in range(half)]
    u = side + top if transpose else top + side
    v = [u[0] - (1 << (depth - 1))] + [u[i] - u[0] for i in range(1, inputs)]
    base = offset + matrix * reduced * reduced * inputs
    red = np.zeros((reduced, reduced), dtype=np.int64)
    for o in range(reduced * reduced):
        weights = [table[base + o * inputs + i] for i in range(inputs)]
        weights = [w - 256 if w >= 128 else w for w in weights]
        value = u[0] + ((32 + sum(w * x for w, x in zip(weights, v))) >> 6)
        value = min((1 << depth) - 1, max(0, value))
        x, y = o % reduced, o // reduced
        if transpose:
            red[x, y] = value
        else:
            red[y, x] = value
    if reduced == size:
        return red
    full = np.zeros((size, size), dtype=np.int64)
    for r in range(reduced):
        row = 2 * r + 1
        for x in range(reduced):
            full[row, 2 * x + 1] = red[r, x]
            before = left[row] if x == 0 else red[r, x - 1]
            full[row, 2 * x] = (before + red[r, x] + 1) >> 1
    for r in range(reduced):
        row = 2 * r
        for column in range(size):
            before = above[column] if r == 0 else full[row - 1, column]
            full[row, column] = (before + full[row + 1, column] + 1) >> 1
    return full


def mip_block(size, depth, transpose, matrix, corner, above, left, corner_ok, above_ok, left_ok,
              table):
    _, plain_above, plain_left = substitute(size, depth, corner, above, left, corner_ok,
                                            above_ok, left_ok)
    return mip_predict(size, depth, transpose, matrix, plain_above, plain_left, table)
