#!/usr/bin/env python3
import argparse
import math
import os
import random

DEPTH_BITS = {0: 8, 1: 10, 2: 12}
COMP_Y, COMP_CB, COMP_CR = 0, 1, 2
CHROMA_DC, CHROMA_DM = 1, 4
MODE_DC = 1

QUANT_SCALE = [26214, 23302, 20560, 18396, 16384, 14564]
DEQUANT_SCALE = [40, 45, 51, 57, 64, 72]
COEF_MIN, COEF_MAX = -32768, 32767
FALLBACK_STEP = {8: 2, 10: 8, 12: 32}
MODEL_CONTEXTS = 117
DOC_DIR = os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "..", "doc")


# SPECIFICATION TABLES
def list_table_rows(path, heading):
    """Rows of the first list-table after a section heading, each a list of cell texts."""
    with open(path) as source:
        lines = source.read().split("\n")
    start = lines.index(heading)
    rows = []
    for line in lines[start:]:
        text = line.strip()
        if text.startswith("* - "):
            rows.append([text[4:]])
        elif text.startswith("- ") and rows:
            rows[-1].append(text[2:])
        elif rows and text and not text.startswith(".."):
            if not line.startswith(" "):
                break
    return rows


def lambda_table():
    rows = list_table_rows(os.path.join(DOC_DIR, "decoding.rst"), "Lambda")
    table = {}
    for row in rows[1:]:
        base = int(row[0])
        for offset, value in enumerate(row[1:]):
            table[base + offset] = int(value)
    return table


def bound_table():
    """bound[q][m] from the coder table of the Bitstream specification."""
    with open(os.path.join(DOC_DIR, "bitstream.rst")) as source:
        lines = source.read().split("\n")
    start = lines.index("Coder table")
    bounds = []
    for line in lines[start:]:
        fields = line.split()
        if len(fields) == 7 and all(field.isdigit() for field in fields):
            if int(fields[0]) != len(bounds):
                raise SystemExit("coder table out of order at q = %s" % fields[0])
            bounds.append((int(fields[5]), int(fields[6])))
    if len(bounds) != 64:
        raise SystemExit("coder table has %d rows" % len(bounds))
    return bounds


LAMBDA = lambda_table()
BOUND = bound_table()


def clip(low, high, value):
    return max(low, min(high, value))


# KERNELS
def dct2_entry(size, k, n):
    """Integer DCT-II entry: 64 sqrt(2) cos(pi (2n + 1) k / 2N), with the usual rounding."""
    table = [64, 90, 89, 87, 83, 80, 75, 70, 64, 57, 50, 43, 36, 25, 18, 9, 0]
    if k == 0:
        return 64
    phase = ((2 * n + 1) * k * (16 // size)) % 64
    if phase <= 16:
        return table[phase]
    if phase <= 32:
        return -table[32 - phase]
    if phase <= 48:
        return -table[phase - 32]
    return table[64 - phase]


def dct2_matrix(size):
    return [[dct2_entry(size, k, n) for n in range(size)] for k in range(size)]


def rounding_shift(value, shift):
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


# TRANSFORMS
def forward(residual, size, bits):
    matrix = dct2_matrix(size)
    log2_size = int(math.log2(size))
    first = log2_size + bits - 9
    second = log2_size + 6
    rows = [[clip(COEF_MIN, COEF_MAX,
                  rounding_shift(sum(matrix[k][n] * residual[y][n] for n in range(size)), first))
             for k in range(size)] for y in range(size)]
    return [[clip(COEF_MIN, COEF_MAX,
                  rounding_shift(sum(matrix[v][y] * rows[y][u] for y in range(size)), second))
             for u in range(size)] for v in range(size)]


def inverse(coef, size, bits):
    matrix = dct2_matrix(size)
    columns = [[clip(COEF_MIN, COEF_MAX,
                     rounding_shift(sum(matrix[v][y] * coef[v][u] for v in range(size)), 7))
                for u in range(size)] for y in range(size)]
    return [[rounding_shift(sum(matrix[u][x] * columns[y][u] for u in range(size)), 20 - bits)
             for x in range(size)] for y in range(size)]


# QUANTIZER
def quantize(coef, size, qp, bits):
    log2_size = int(math.log2(size))
    shift = 14 + qp // 6 + 15 - bits - log2_size
    offset = 171 << (shift - 9)
    levels = []
    for row in coef:
        out = []
        for value in row:
            magnitude = (abs(value) * QUANT_SCALE[qp % 6] + offset) >> shift
            magnitude = min(magnitude, COEF_MAX)
            out.append(-magnitude if value < 0 else magnitude)
        levels.append(out)
    return levels


def dequantize(levels, size, qp, bits):
    log2_size = int(math.log2(size))
    shift = bits + log2_size - 9
    scale = DEQUANT_SCALE[qp % 6] << (qp // 6)
    return [[clip(COEF_MIN, COEF_MAX, rounding_shift(level * scale, shift)) for level in row]
            for row in levels]


# PREDICTION
def substitute(corner, above, left, available_corner, available_above, available_left, bits):
    """Fill missing references from bottom-left to top-right, each from the one before."""
    order = [left[i] for i in reversed(range(len(left)))] + [corner] + above
    flags = ([available_left[i] for i in reversed(range(len(left)))] + [available_corner] +
             available_above)
    if not any(flags):
        order = [1 << (bits - 1)] * len(order)
    else:
        first = flags.index(True)
        if not flags[0]:
            order[0] = order[first]
        for i in range(1, len(order)):
            if not flags[i]:
                order[i] = order[i - 1]
    count = len(left)
    left_out = list(reversed(order[:count]))
    return order[count], order[count + 1:], left_out


def dc_value(above, left, size):
    total = sum(above[:size]) + sum(left[:size])
    return (total + size) >> (int(math.log2(size)) + 1)


def dc_block(above, left, size, luma):
    dc = dc_value(above, left, size)
    block = [[dc] * size for _ in range(size)]
    if luma:
        block[0][0] = (left[0] + 2 * dc + above[0] + 2) >> 2
        for x in range(1, size):
            block[0][x] = (above[x] + 3 * dc + 2) >> 2
        for y in range(1, size):
            block[y][0] = (left[y] + 3 * dc + 2) >> 2
    return block


# DEPENDENT QUANTIZATION
STATE_NEXT = [[0, 2], [2, 0], [1, 3], [3, 1]]


def bin_cost(states, context, value):
    state = states[context]
    mps = 1 if state >= 64 else 0
    lps_index = 127 - state if mps else state
    return BOUND[lps_index][0 if value == mps else 1]


def rho0(states, luma, state, position_class, level):
    d = max(0, state - 1)
    e = state >> 1
    sig = 48 + 9 * d + 3 * position_class if luma else 75 + 6 * d + 3 * position_class
    gt1 = 93 + 4 * e if luma else 101 + 2 * e
    par, gt3 = (105, 111) if luma else (109, 115)
    if level == 0:
        return bin_cost(states, sig, 0)
    if level == 1:
        return bin_cost(states, sig, 1) + bin_cost(states, gt1, 0) + 16
    return (bin_cost(states, sig, 1) + bin_cost(states, gt1, 1) + bin_cost(states, par, level & 1) +
            bin_cost(states, gt3, 1 if level >= 4 else 0) + 16)


def remainder_bins(value):
    """Bins of a remainder at Rice parameter 0: unary below 4, then order-1 Exp-Golomb."""
    if value < 4:
        return value + 1
    return 4 + exp_golomb_length(value - 4, 1)


def exp_golomb_length(value, order):
    length = order
    while value >= (1 << length):
        value -= 1 << length
        length += 1
    return 2 * length - order + 1


def diagonal_order(side):
    return sorted(((x, y) for y in range(side) for x in range(side)), key=lambda p: (p[0] + p[1], p[0]))


def scan_order(size):
    return [(4 * gx + x, 4 * gy + y) for gx, gy in diagonal_order(size // 4)
            for x, y in diagonal_order(4)]


def dependent_value(level, state, size, qp, bits):
    q = qp + 1
    t = bits + int(math.log2(size)) - 9
    if level == 0:
        return 0
    sign = 1 if level > 0 else -1
    w = 2 * level if state < 2 else 2 * level - sign
    return clip(COEF_MIN, COEF_MAX,
                (w * DEQUANT_SCALE[q % 6] * (1 << (q // 6)) + (1 << t)) >> (t + 1))


def trellis(coef, size, luma, qp, bits, states):
    """Viterbi search of the Encoder algorithm, one position at a time."""
    n = int(math.log2(size))
    q = qp + 1
    k = 2 * (bits + n - 15)
    k_plus, k_minus = max(k, 0), max(-k, 0)
    lam = LAMBDA[qp]
    unit = (lam << k_minus) >> 8
    shift = 28 + q // 6 - bits - n
    terms = {}
    for state in range(4):
        for position_class in range(3):
            for kind in range(6):
                level = kind if kind < 4 else 4 + (kind & 1)
                rate = rho0(states, luma, state, position_class, level)
                terms[(state, position_class, kind)] = ((lam * rate) << k_minus) >> 12

    def kind_of(level):
        return level if level < 4 else 4 + (level & 1)

    order = scan_order(size)
    cost = [0, None, None, None]
    history = []
    for x, y in reversed(order):
        a = abs(coef[y][x])
        m = (a * QUANT_SCALE[q % 6]) >> shift
        if luma:
            position_class = 0 if x + y < 2 else 1 if x + y < 5 else 2
        else:
            position_class = 0 if x + y < 2 else 1
        new_cost = [None] * 4
        new_from = [None] * 4
        for state in range(4):
            if cost[state] is None:
                continue
            base = (m >> 1) if state < 2 else ((m + 1) >> 1)
            candidates = []
            for level in (0, base, base + 1):
                level = min(level, COEF_MAX)
                if level not in candidates:
                    candidates.append(level)
            for level in candidates:
                error = a - abs(dependent_value(level, state, size, qp, bits))
                branch = (error * error) << k_plus
                branch += terms[(state, position_class, kind_of(level))]
                if level >= 4:
                    branch += remainder_bins((level - 4) >> 1) * unit
                total = cost[state] + branch
                target = STATE_NEXT[state][level & 1]
                if new_cost[target] is None or total < new_cost[target]:
                    new_cost[target] = total
                    new_from[target] = (state, level)
                elif total == new_cost[target]:
                    previous_state, previous_level = new_from[target]
                    if (state, level) < (previous_state, previous_level):
                        new_from[target] = (state, level)
        history.append(new_from)
        cost = new_cost
    end = min((value, state) for state, value in enumerate(cost) if value is not None)[1]
    levels = [[0] * size for _ in range(size)]
    state = end
    for (x, y), choices in zip(order, reversed(history)):
        previous_state, level = choices[state]
        levels[y][x] = -level if coef[y][x] < 0 else level
        state = previous_state
    return levels


def dequantize_dependent(levels, size, qp, bits):
    out = [[0] * size for _ in range(size)]
    state = 0
    for x, y in reversed(scan_order(size)):
        level = levels[y][x]
        out[y][x] = dependent_value(level, state, size, qp, bits)
        state = STATE_NEXT[state][level & 1]
    return out


# CTU WALK
def z_index(x, y):
    bx, by = x // 4, y // 4
    return ((by >> 1) << 3) | ((bx >> 1) << 2) | ((by & 1) << 1) | (bx & 1)


def luma_tus(split16, split8):
    if not split16:
        return [(0, 0, 16)]
    tus = []
    for quadrant in range(4):
        qx, qy = (quadrant & 1) * 8, (quadrant >> 1) * 8
        if not (split8 >> quadrant) & 1:
            tus.append((qx, qy, 8))
        else:
            for block in range(4):
                tus.append((qx + (block & 1) * 4, qy + (block >> 1) * 4, 4))
    return tus


class Ctu:
    pass


def code_tu(ctu, comp, x0, y0, size, plane, original, stride, refs, bits, qp):
    corner, above, left, ok_corner, ok_above, ok_left = refs
    corner, above, left = substitute(corner, above, left, ok_corner, ok_above, ok_left, bits)
    pred = dc_block(above, left, size, comp == COMP_Y)
    residual = [[original[(y0 + y) * stride + x0 + x] - pred[y][x] for x in range(size)]
                for y in range(size)]
    coef = forward(residual, size, bits)
    if ctu.dq_en:
        levels = trellis(coef, size, comp == COMP_Y, qp, bits, ctu.snapshot)
        rebuilt = inverse(dequantize_dependent(levels, size, qp, bits), size, bits)
    else:
        levels = quantize(coef, size, qp, bits)
        rebuilt = inverse(dequantize(levels, size, qp, bits), size, bits)
    for y in range(size):
        for x in range(size):
            plane[(y0 + y) * stride + x0 + x] = clip(0, (1 << bits) - 1,
                                                     pred[y][x] + rebuilt[y][x])
        ctu.level_rows.append((comp, y0 + y, x0, int(math.log2(size)) - 2,
                               levels[y] + [0] * (16 - size)))
    ctu.tu_notices.append((comp, x0, y0, int(math.log2(size)) - 2, 0))


def luma_refs(ctu, recon, x0, y0, size):
    above, ok_above, left, ok_left = [], [], [], []
    own = z_index(x0, y0)
    for i in range(32):
        x = x0 + i
        value, ok = 0, False
        if y0 == 0:
            if x < 32:
                value = ctu.above_luma[16 + x]
            ok = ctu.above_available and (x < 16 or (x < 32 and not ctu.last_col))
        elif x < 16:
            value = recon[(y0 - 1) * 16 + x]
            ok = i < size or z_index(x, y0 - 1) < own
        above.append(value)
        ok_above.append(ok and i < 2 * size)
    for i in range(32):
        y = y0 + i
        value, ok = 0, False
        if y < 16:
            if x0 == 0:
                value, ok = ctu.left_luma[y], ctu.left_available
            else:
                value = recon[y * 16 + x0 - 1]
                ok = i < size or z_index(x0 - 1, y) < own
        left.append(value)
        ok_left.append(ok and i < 2 * size)
    if x0 == 0 and y0 == 0:
        corner, ok_corner = ctu.above_luma[15], ctu.above_available and ctu.left_available
    elif x0 == 0:
        corner, ok_corner = ctu.left_luma[y0 - 1], ctu.left_available
    elif y0 == 0:
        corner, ok_corner = ctu.above_luma[16 + x0 - 1], ctu.above_available
    else:
        corner, ok_corner = recon[(y0 - 1) * 16 + x0 - 1], True
    # availability is decided per four samples
    ok_above = [ok_above[i - i % 4] for i in range(32)]
    ok_left = [ok_left[i - i % 4] for i in range(32)]
    return corner, above, left, ok_corner, ok_above, ok_left


def chroma_refs(ctu, above_row, left_column):
    above = [above_row[8 + i] for i in range(16)] + [0] * 16
    ok_above = [ctu.above_available and (i < 8 or not ctu.last_col) for i in range(16)]
    ok_above += [False] * 16
    left = list(left_column) + [0] * 24
    ok_left = [ctu.left_available] * 8 + [False] * 24
    corner = above_row[7]
    return corner, above, left, ctu.above_available and ctu.left_available, ok_above, ok_left


def fallback(ctu, bits):
    step = FALLBACK_STEP[bits]
    shift = int(math.log2(step))

    def dc_of(above, left, size):
        corner, above, left = substitute(0, above + [0] * size, left + [0] * size,
                                         False,
                                         [ctu.above_available] * size + [False] * size,
                                         [ctu.left_available] * size + [False] * size, bits)
        return dc_value(above, left, size)

    luma_dc = dc_of(ctu.above_luma[16:32], ctu.left_luma, 16)
    blocks = []
    for quadrant in range(4):
        qx, qy = (quadrant & 1) * 8, (quadrant >> 1) * 8
        blocks.append((luma_dc, [ctu.luma[(qy + y) * 16 + qx + x]
                                 for y in range(8) for x in range(8)]))
    if ctu.chroma_420:
        blocks.append((dc_of(ctu.above_cb[8:16], ctu.left_cb, 8), ctu.cb))
        blocks.append((dc_of(ctu.above_cr[8:16], ctu.left_cr, 8), ctu.cr))
    offsets, flats = [], []
    for dc, samples in blocks:
        mean = (sum(samples) + 32) >> 6
        diff = mean - dc
        level = (abs(diff) + step // 2) >> shift
        level = -level if diff < 0 else level
        offsets.append(level)
        flats.append(clip(0, (1 << bits) - 1, dc + level * step))
    while len(offsets) < 6:
        offsets.append(0)
        flats.append(0)
    return offsets, flats


def reconstruct(ctu):
    bits = DEPTH_BITS[ctu.depth]
    ctu.level_rows, ctu.tu_notices = [], []
    luma = [0] * 256
    cb = [0] * 64
    cr = [0] * 64
    if ctu.chroma_420:
        code_tu(ctu, COMP_CB, 0, 0, 8, cb, ctu.cb, 8,
                chroma_refs(ctu, ctu.above_cb, ctu.left_cb), bits, ctu.qp)
        code_tu(ctu, COMP_CR, 0, 0, 8, cr, ctu.cr, 8,
                chroma_refs(ctu, ctu.above_cr, ctu.left_cr), bits, ctu.qp)
    ctu.luma_refs = []
    for x0, y0, size in luma_tus(ctu.split16, ctu.split8):
        refs = luma_refs(ctu, luma, x0, y0, size)
        ctu.luma_refs.append((x0, y0, int(math.log2(size)) - 2, refs))
        code_tu(ctu, COMP_Y, x0, y0, size, luma, ctu.luma, 16, refs, bits, ctu.qp)
    ctu.offsets, flats = fallback(ctu, bits)
    if ctu.fallback:
        luma = [flats[(y // 8) * 2 + x // 8] for y in range(16) for x in range(16)]
        cb = [flats[4]] * 64
        cr = [flats[5]] * 64
    if not ctu.chroma_420:
        cb = [0] * 64
        cr = [0] * 64
    ctu.recon_luma, ctu.recon_cb, ctu.recon_cr = luma, cb, cr


# STIMULUS
def texture(rng, kind, count, stride, bits):
    top = (1 << bits) - 1
    if kind == "noise":
        return [rng.randint(0, top) for _ in range(count)]
    if kind == "full":
        return [rng.choice((0, top)) for _ in range(count)]
    if kind == "flat":
        value = rng.randint(0, top)
        return [value] * count
    if kind == "edge":
        angle = rng.uniform(0, math.pi)
        low, high = rng.randint(0, top), rng.randint(0, top)
        return [high if (i % stride) * math.cos(angle) + (i // stride) * math.sin(angle) >
                stride / 2 else low for i in range(count)]
    start, slope_x, slope_y = rng.randint(0, top), rng.randint(-40, 40), rng.randint(-40, 40)
    return [clip(0, top, start + slope_x * (i % stride) + slope_y * (i // stride))
            for i in range(count)]


def snapshot(rng):
    """Context states as the store would send them. Equal states make many ties."""
    kind = rng.random()
    if kind < 0.1:
        states = [rng.randint(0, 127)] * MODEL_CONTEXTS
    elif kind < 0.2:
        states = [rng.choice((0, 127))] * MODEL_CONTEXTS
    else:
        states = [rng.randint(0, 127) for _ in range(MODEL_CONTEXTS)]
    return states + [rng.randint(0, 127) for _ in range(128 - MODEL_CONTEXTS)]


def make_ctus(rng, rows, width, split4, dq_en, split4_only, monochrome):
    ctus = []
    kinds = ["noise", "full", "flat", "edge", "ramp"]
    for row in range(rows):
        depth = row % 3
        bits = DEPTH_BITS[depth]
        chroma_420 = rng.random() < 0.75 and not monochrome
        above_available = row > 0 and rng.random() < 0.7
        gap = 0 if row == 0 else rng.randint(0, 2)
        for col in range(width):
            ctu = Ctu()
            ctu.row, ctu.col, ctu.ctx = row, col, row & 1
            ctu.depth, ctu.chroma_420 = depth, chroma_420
            qp_max = 51 + 6 * (bits - 8)
            ctu.qp = rng.choice((0, qp_max)) if rng.random() < 0.25 else rng.randint(0, qp_max)
            ctu.dq_en = dq_en
            ctu.snapshot = snapshot(rng)
            ctu.first_col, ctu.last_col = col == 0, col == width - 1
            ctu.above_available, ctu.left_available = above_available, col > 0
            ctu.gap = gap if col == 0 else 0
            ctu.offset = rng.randint(0, 447) if col == 0 and row > 0 else 0
            if row > 0 and col == 0 and ctus[-1].reset_at:
                # decide takes this CTU's snapshot before the reset of the CTU ahead of it
                ctu.gap = 0
                ctu.offset = rng.randint(0, ctus[-1].reset_at - 1)
            shape = rng.random()
            ctu.split16 = shape >= 0.2
            ctu.split8 = 0xF if shape >= 0.6 else rng.randint(0, 15)
            if row == 0 and col == 0:
                ctu.split16, ctu.split8 = True, 0xF
            if not split4:
                ctu.split8 = 0
            if split4_only:
                ctu.split16, ctu.split8 = True, 0xF
            ctu.chroma_mode = rng.choice((CHROMA_DC, CHROMA_DM))
            ctu.fallback = rng.random() < 0.25
            ctu.reset_at = 0
            if row == 3 and col == width - 1:
                ctu.reset_at = rng.randint(1, 447)
            kind = rng.choice(kinds)
            ctu.luma = texture(rng, kind, 256, 16, bits)
            ctu.cb = texture(rng, kind, 64, 8, bits)
            ctu.cr = texture(rng, kind, 64, 8, bits)
            ctu.above_luma = texture(rng, rng.choice(kinds), 48, 48, bits)
            ctu.above_cb = texture(rng, rng.choice(kinds), 24, 24, bits)
            ctu.above_cr = texture(rng, rng.choice(kinds), 24, 24, bits)
            if not above_available:
                ctu.above_luma = [0] * 48
                ctu.above_cb = [0] * 24
                ctu.above_cr = [0] * 24
            elif ctu.last_col:
                ctu.above_luma[32:] = [0] * 16
                ctu.above_cb[16:] = [0] * 8
                ctu.above_cr[16:] = [0] * 8
            if col == 0:
                ctu.above_luma[:16] = [0] * 16
                ctu.above_cb[:8] = [0] * 8
                ctu.above_cr[:8] = [0] * 8
            ctus.append(ctu)
    return ctus


def write(ctus, path):
    previous = None
    with open(path, "w") as out:
        out.write("%x\n" % len(ctus))
        for ctu in ctus:
            if ctu.left_available:
                ctu.left_luma = [previous.recon_luma[y * 16 + 15] for y in range(16)]
                ctu.left_cb = [previous.recon_cb[y * 8 + 7] for y in range(8)]
                ctu.left_cr = [previous.recon_cr[y * 8 + 7] for y in range(8)]
            else:
                ctu.left_luma, ctu.left_cb, ctu.left_cr = [0] * 16, [0] * 8, [0] * 8
            reconstruct(ctu)
            previous = ctu

            def line(values, bits=16):
                out.write(" ".join("%x" % (v & ((1 << bits) - 1)) for v in values) + "\n")

            line([ctu.gap, ctu.ctx, ctu.row, ctu.col, ctu.qp, ctu.first_col, ctu.last_col,
                  ctu.above_available, ctu.left_available, ctu.depth, ctu.chroma_420,
                  ctu.split16, ctu.split8, ctu.chroma_mode, ctu.fallback, ctu.reset_at, ctu.dq_en,
                  ctu.offset])
            line(ctu.snapshot)
            line(ctu.luma)
            line(ctu.cb)
            line(ctu.cr)
            line(ctu.above_luma + ctu.above_cb + ctu.above_cr)
            line([len(ctu.level_rows)])
            for comp, y, x0, log2_size_m2, levels in sorted(ctu.level_rows):
                line([comp, y, x0, log2_size_m2] + levels)
            line([len(ctu.tu_notices)])
            for notice in ctu.tu_notices:
                line(list(notice))
            line(ctu.offsets)
            line(ctu.recon_luma + ctu.recon_cb + ctu.recon_cr)
            # raw references of every luma TU before substitution, as the lane gathers them
            line([len(ctu.luma_refs)])
            for x0, y0, log2_size_m2, refs in ctu.luma_refs:
                corner, above, left, ok_corner, ok_above, ok_left = refs
                line([x0, y0, log2_size_m2, int(ok_corner), corner] + above +
                     [int(ok) for ok in ok_above] + left + [int(ok) for ok in ok_left])


def check_model(program, count, seed):
    """Compare the trellis and dependent dequantizer above with the C model's on random TUs."""
    import subprocess
    rng = random.Random(seed)
    cases = []
    for _ in range(count):
        size = rng.choice((4, 8, 16))
        luma = 1 if size != 8 else rng.choice((0, 1))
        bits = rng.choice((8, 10, 12))
        qp_max = 51 + 6 * (bits - 8)
        qp = rng.choice((0, qp_max)) if rng.random() < 0.3 else rng.randint(0, qp_max)
        states = snapshot(rng)
        kind = rng.randint(0, 4)
        coef = []
        for _ in range(size * size):
            if kind == 0:
                value = rng.randint(COEF_MIN, COEF_MAX)
            elif kind == 1:
                value = rng.randint(-300, 300)
            elif kind == 2:
                value = rng.choice((COEF_MIN, COEF_MAX, -1, 0, 1))
            elif kind == 3:
                value = rng.randint(-2000, 2000) if rng.random() < 0.2 else 0
            else:
                value = 0
            coef.append(value)
        cases.append((size, luma, qp, bits, states, coef))
    text = "".join("%d %d %d %d %s %s\n" % (size, luma, qp, bits,
                                             " ".join(map(str, states[:MODEL_CONTEXTS])),
                                             " ".join(map(str, coef)))
                   for size, luma, qp, bits, states, coef in cases)
    lines = subprocess.run([program], input=text, capture_output=True, text=True,
                           check=True).stdout.split("\n")
    mismatches = 0
    for (size, luma, qp, bits, states, coef), line in zip(cases, lines):
        block = [coef[y * size:(y + 1) * size] for y in range(size)]
        levels = trellis(block, size, luma, qp, bits, states)
        values = dequantize_dependent(levels, size, qp, bits)
        mine = ([levels[y][x] for y in range(size) for x in range(size)] +
                [values[y][x] for y in range(size) for x in range(size)])
        if line.split() != [str(value) for value in mine]:
            mismatches += 1
    print("reference trellis against the model: %d TUs, %d mismatches" % (count, mismatches))
    return mismatches == 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--check-model", metavar="PROGRAM",
                        help="compare the reference trellis with the model's and exit")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rows", type=int, default=6)
    parser.add_argument("--width", type=int, default=4)
    parser.add_argument("--no-split4", action="store_true", help="draw no 4x4 CUs")
    parser.add_argument("--dq", action="store_true", help="enable dependent quantization")
    parser.add_argument("--split4-only", action="store_true", help="split every CTU into 4x4 CUs")
    parser.add_argument("--monochrome", action="store_true", help="draw 4:0:0 rows only")
    parser.add_argument("--out")
    args = parser.parse_args()
    if args.check_model:
        raise SystemExit(0 if check_model(args.check_model, 600, args.seed) else 1)
    if not args.out:
        parser.error("--out is required")
    rng = random.Random(args.seed)
    write(make_ctus(rng, args.rows, args.width, not args.no_split4, args.dq, args.split4_only,
                    args.monochrome), args.out)


if __name__ == "__main__":
    main()
