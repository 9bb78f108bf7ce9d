NUM_CONTEXTS = 128
T_BITS = 8
C_MAX = 440
CODER_OVERHEAD = 8
CTX_LIMIT = 768
QP_PRED_START = 32

# CONTEXT LIST
CTX = {
    "fallback": 0, "qp_delta": 1, "split16": 2, "split8": 3, "mip": 4, "mpm": 7,
    "chroma_mode": 8, "cbf_luma": 9, "cbf_chroma": 12, "mts": 14, "last_x": 18, "last_y": 31,
    "csbf": 44, "sig_luma": 48, "sig_chroma": 75, "gt1_luma": 93, "gt1_chroma": 101,
    "par_luma": 105, "par_chroma": 109, "gt3_luma": 111, "gt3_chroma": 115,
}

INITIAL = [64] * NUM_CONTEXTS
_init_groups = [
    (0, [8]), (1, [40]), (2, [64]), (3, [64]), (4, [40] * 3), (7, [80]), (8, [40]),
    (9, [88, 80, 72]), (12, [56, 56]), (14, [40, 64, 64, 64]), (18, [72] * 13), (31, [72] * 13),
    (44, [72, 100, 56, 88]), (48, [40, 64, 88] * 9), (75, [40, 64, 88] * 6),
    (93, [48, 60, 72, 84] * 2), (101, [48, 72] * 2), (105, [64] * 4), (109, [64] * 2),
    (111, [40, 52, 64, 76]), (115, [40, 64]),
]
for _base, _values in _init_groups:
    INITIAL[_base:_base + len(_values)] = _values


def rlps(q, j):
    return ((2 * q + 1) * (288 + 64 * j) + 128) >> 8


def bound16(q, is_lps):
    best = 0
    for rng in range(256, 511):
        r = rlps(q, (rng >> 6) & 3)
        sub = r if is_lps else rng - r
        b = 0
        while rng ** 16 > (sub ** 16) * (1 << b):
            b += 1
        best = max(best, b)
    return best


BOUND = [[bound16(q, 0), bound16(q, 1)] for q in range(64)]


def lps_index(s):
    return min(s, 127 - s)


def mps(s):
    return 1 if s >= 64 else 0


# ARITHMETIC CODER
class Encoder:
    def __init__(self):
        self.low = 0
        self.range = 510
        self.t = 0

    def ctx(self, b, s):
        r = rlps(lps_index(s), (self.range >> 6) & 3)
        self.range -= r
        if b != mps(s):
            self.low += self.range
            self.range = r
        while self.range < 256:
            self.range <<= 1
            self.low <<= 1
            self.t += 1

    def bypass(self, b):
        self.low = (self.low << 1) + b * self.range
        self.t += 1

    def terminate(self):
        v = (self.low + 255) & ~255
        nbits = self.t + 1
        value = v >> 8
        nbytes = (nbits + 7) // 8
        value <<= nbytes * 8 - nbits
        return value.to_bytes(nbytes, "big") if nbytes else b""


class Decoder:
    def __init__(self, data):
        self.data = data
        self.pos = 0
        self.range = 510
        self.value = 0
        for _ in range(9):
            self.value = (self.value << 1) | self.bit()

    def bit(self):
        byte = self.pos >> 3
        b = 0
        if byte < len(self.data):
            b = (self.data[byte] >> (7 - (self.pos & 7))) & 1
        self.pos += 1
        return b

    def ctx(self, s):
        r = rlps(lps_index(s), (self.range >> 6) & 3)
        self.range -= r
        if self.value < self.range:
            b = mps(s)
        else:
            b = 1 - mps(s)
            self.value -= self.range
            self.range = r
        while self.range < 256:
            self.range <<= 1
            self.value = (self.value << 1) | self.bit()
        return b

    def bypass(self):
        self.value = (self.value << 1) | self.bit()
        if self.value >= self.range:
            self.value -= self.range
            return 1
        return 0


# GROUPS AND BOUND
def make_groups(bins):
    """bins: list of (ctx_id or None, bin). Returns list of (ctx list, bypass list)."""
    groups = []
    for ctx_id, b in bins:
        if ctx_id is not None:
            if not groups or groups[-1][1] or len(groups[-1][0]) == 2:
                groups.append(([], []))
            groups[-1][0].append((ctx_id, b))
        else:
            if not groups or len(groups[-1][1]) == 8:
                groups.append(([], []))
            groups[-1][1].append(b)
    return groups


def ctu_bound(bins, states):
    sc = 0
    nb = 0
    for ctx_id, b in bins:
        if ctx_id is None:
            nb += 1
        else:
            s = states[ctx_id]
            sc += BOUND[lps_index(s)][1 if b != mps(s) else 0]
    return (sc + 15) // 16 + nb + 1


def fallback_cost(chroma_420):
    nb = 54 if chroma_420 else 36
    return (BOUND[8][1] + 16 * nb + 15) // 16 + 1


def update_states(states, counts):
    out = list(states)
    for c in range(NUM_CONTEXTS):
        if c == CTX["fallback"]:
            continue
        n0, n1 = counts[c]
        n = n0 + n1
        if n == 0:
            continue
        length = n.bit_length()
        delta = 128 * n1 - n * states[c]
        out[c] = max(0, min(127, states[c] + ((delta + (1 << length)) >> (length + 1))))
    return out


# BINARIZATION HELPERS
def exp_golomb(v, k):
    out = []
    while v >= (1 << k):
        out.append(1)
        v -= 1 << k
        k += 1
    out.append(0)
    out += [(v >> (k - 1 - i)) & 1 for i in range(k)]
    return out


def rice(v, r):
    if (v >> r) < 4:
        return [1] * (v >> r) + [0] + [(v >> (r - 1 - i)) & 1 for i in range(r)]
    return [1] * 4 + exp_golomb(v - (4 << r), r + 1)


def fixed(v, n):
    return [(v >> (n - 1 - i)) & 1 for i in range(n)]


def diag_order(size):
    cells = [(x, y) for y in range(size) for x in range(size)]
    return sorted(cells, key=lambda c: (c[0] + c[1], c[0]))


SCAN4 = diag_order(4)
GROUP_IDX = [0, 1, 2, 3, 4, 4, 5, 5, 6, 6, 6, 6, 7, 7, 7, 7]
MIN_IN_GROUP = [0, 1, 2, 3, 4, 6, 8, 12]
T = [[0, 2], [2, 0], [1, 3], [3, 1]]


def scan_positions(n):
    order = []
    for gx, gy in diag_order(n // 4):
        for x, y in SCAN4:
            order.append((4 * gx + x, 4 * gy + y))
    return order


def pv(a):
    return a if a < 4 else 4 + (a & 1)


def r2_param(sa):
    return 0 if sa < 12 else 1 if sa < 24 else 2 if sa < 48 else 3


def r3_param(sa):
    return 0 if sa < 4 else 1 if sa < 10 else 2 if sa < 22 else 3 if sa < 46 else 4


TU_RESERVE = {("luma", 4): 11, ("luma", 8): 17, ("luma", 16): 33, ("chroma", 8): 13}
GROUP_RESERVE = {("luma", 4): 0, ("luma", 8): 2, ("luma", 16): 14, ("chroma", 8): 2}


class CtuCoder:
    """Binarizes one normal CTU into (ctx_id or None, bin) pairs."""

    def __init__(self, dq_en, mts_en, mip_en, chroma_420):
        self.dq_en = dq_en
        self.mts_en = mts_en
        self.mip_en = mip_en
        self.chroma_420 = chroma_420
        self.bins = []
        self.nctx = 0
        self.bypass_mode = False

    def ctx(self, ctx_id, b):
        self.bins.append((ctx_id, b))
        self.nctx += 1

    def byp(self, bits):
        for b in bits:
            self.bins.append((None, b))

    def residual(self, levels, n, comp, reserve_after, mts_index):
        """levels[y][x]; comp 'luma' or 'chroma'; returns nothing, appends bins."""
        chroma = comp == "chroma"
        order = scan_positions(n)
        nz = [i for i, (x, y) in enumerate(order) if levels[y][x] != 0]
        cbf = 1 if nz else 0
        if chroma:
            self.ctx(CTX["cbf_chroma"] + self.chroma_comp, cbf)
        else:
            self.ctx(CTX["cbf_luma"] + {4: 0, 8: 1, 16: 2}[n], cbf)
        if not cbf:
            return
        if not chroma and self.mts_en:
            for i in range(4):
                bit = 1 if mts_index > i else 0
                self.ctx(CTX["mts"] + i, bit)
                if not bit:
                    break
        last = nz[-1]
        lx, ly = order[last]
        if chroma:
            offset, shift = 10, 1
        else:
            offset, shift = {4: (0, 0), 8: (3, 1), 16: (6, 1)}[n]
        gmax = GROUP_IDX[n - 1]
        for base, value in ((CTX["last_x"], lx), (CTX["last_y"], ly)):
            g = GROUP_IDX[value]
            for i in range(g):
                self.ctx(base + offset + (i >> shift), 1)
            if g < gmax:
                self.ctx(base + offset + (g >> shift), 0)
        for value in (lx, ly):
            g = GROUP_IDX[value]
            if g > 3:
                self.byp(fixed(value - MIN_IN_GROUP[g], (g >> 1) - 1))

        def level(x, y):
            if 0 <= x < n and 0 <= y < n:
                return abs(levels[y][x])
            return 0

        ngroups = (n // 4) ** 2
        group_cells = diag_order(n // 4)
        last_group = last // 16
        flags = {}
        state = 0
        reserve = reserve_after + GROUP_RESERVE[(comp, n)]
        c = 1 if chroma else 0
        for g in range(last_group, -1, -1):
            gx, gy = group_cells[g]
            positions = list(range(15 if g != last_group else last % 16, -1, -1))
            coded = any(levels[4 * gy + SCAN4[p][1]][4 * gx + SCAN4[p][0]] for p in range(16))
            if g != last_group and g != 0:
                right = flags.get((gx + 1, gy), 0)
                below = flags.get((gx, gy + 1), 0)
                self.ctx(CTX["csbf"] + 2 * c + min(1, right + below), 1 if coded else 0)
                flags[(gx, gy)] = 1 if coded else 0
            else:
                flags[(gx, gy)] = 1
                coded = True
            if not coded:
                for p in positions:
                    state = T[state][0]
                continue
            np_ = len(positions)
            if not self.bypass_mode and self.nctx + 4 * np_ + reserve > CTX_LIMIT:
                self.bypass_mode = True
            cells = [(4 * gx + SCAN4[p][0], 4 * gy + SCAN4[p][1]) for p in positions]
            is_last = [(g == last_group and p == last % 16) for p in positions]
            signs = []
            if not self.bypass_mode:
                remainders = []
                for (x, y), lastpos in zip(cells, is_last):
                    a = abs(levels[y][x])
                    nb = [level(x + 1, y), level(x, y + 1), level(x + 1, y + 1)]
                    total = sum(pv(v) for v in nb)
                    nzc = sum(1 for v in nb if v)
                    u = min(2, (total + 1) >> 1)
                    gg = min(3, total - nzc)
                    d = max(0, state - 1) if self.dq_en else 0
                    e = state >> 1 if self.dq_en else 0
                    if chroma:
                        p = 0 if x + y < 2 else 1
                        sig_ctx = CTX["sig_chroma"] + 6 * d + 3 * p + u
                        gt1_ctx = CTX["gt1_chroma"] + 2 * e + min(gg, 1)
                        par_ctx = CTX["par_chroma"] + min(gg, 1)
                        gt3_ctx = CTX["gt3_chroma"] + min(gg, 1)
                    else:
                        p = 0 if x + y < 2 else 1 if x + y < 5 else 2
                        sig_ctx = CTX["sig_luma"] + 9 * d + 3 * p + u
                        gt1_ctx = CTX["gt1_luma"] + 4 * e + gg
                        par_ctx = CTX["par_luma"] + gg
                        gt3_ctx = CTX["gt3_luma"] + gg
                    if not lastpos:
                        self.ctx(sig_ctx, 1 if a else 0)
                    if a:
                        self.ctx(gt1_ctx, 1 if a > 1 else 0)
                        if a > 1:
                            self.ctx(par_ctx, a & 1)
                            self.ctx(gt3_ctx, 1 if a > 3 else 0)
                            if a > 3:
                                remainders.append(((a - 4) >> 1, x, y))
                        signs.append(1 if levels[y][x] < 0 else 0)
                    state = T[state][a & 1]
                for v, x, y in remainders:
                    sa = level(x + 1, y) + level(x, y + 1) + level(x + 1, y + 1)
                    self.byp(rice(v, r2_param(sa)))
            else:
                for (x, y), lastpos in zip(cells, is_last):
                    a = abs(levels[y][x])
                    sa = level(x + 1, y) + level(x, y + 1) + level(x + 1, y + 1)
                    self.byp(rice(a - (1 if lastpos else 0), r3_param(sa)))
                    if a:
                        signs.append(1 if levels[y][x] < 0 else 0)
                    state = T[state][a & 1]
            self.byp(signs)


def cu_list(split16, split8):
    """(start block, size) of every CU in z-order."""
    if not split16:
        return [(0, 16)]
    cus = []
    for q in range(4):
        if split8[q]:
            cus += [(4 * q + i, 4) for i in range(4)]
        else:
            cus.append((4 * q, 8))
    return cus


def zorder_xy(block):
    x = (block & 1) | ((block >> 1) & 2)
    y = ((block >> 1) & 1) | ((block >> 2) & 2)
    return x, y


def xy_zorder(x, y):
    return (x & 1) | ((y & 1) << 1) | ((x & 2) << 1) | ((y & 2) << 2)


def mpm_list(a, b):
    if a == b:
        if a < 2:
            return [0, 1, 26]
        return [a, 2 + ((a + 29) % 32), 2 + ((a - 1) % 32)]
    for third in (0, 1, 26):
        if third != a and third != b:
            return [a, b, third]
    raise AssertionError


def binarize_ctu(ctu, frame, qp_pred, left_modes):
    """ctu: dict with qp, split16, split8, modes {block: (mip, transpose, index)}, mts {block},
    chroma_mode (0..3 explicit, 4 DM), levels: luma 16x16, cb, cr 8x8 lists [y][x].
    left_modes: modes of the left CTU's right column blocks (by 4x4 row), or None.
    Returns (bins, context-coded bin count, right column modes)."""
    coder = CtuCoder(frame["dq_en"], frame["mts_en"], frame["mip_en"], frame["chroma_420"])
    coder.ctx(CTX["fallback"], 0)
    delta = ctu["qp"] - qp_pred
    coder.ctx(CTX["qp_delta"], 1 if delta else 0)
    if delta:
        coder.byp([1 if delta < 0 else 0] + exp_golomb(abs(delta) - 1, 0))
    coder.ctx(CTX["split16"], ctu["split16"])
    if ctu["split16"]:
        for q in range(4):
            coder.ctx(CTX["split8"], ctu["split8"][q])
    cus = cu_list(ctu["split16"], ctu["split8"])
    block_cu = {}
    for start, size in cus:
        count = (size // 4) ** 2
        for i in range(count):
            block_cu[start + i] = start

    def mode_for_mpm(block):
        mip, _, index = ctu["modes"][block_cu[block]]
        return 0 if mip else index

    for start, size in cus:
        mip, transpose, index = ctu["modes"][start]
        size_class = {4: 0, 8: 1, 16: 2}[size]
        if frame["mip_en"]:
            coder.ctx(CTX["mip"] + size_class, mip)
        if mip:
            bits = [transpose]
            if size == 4:
                bits += fixed(index, 4)
            elif size == 8:
                bits += fixed(index, 3)
            else:
                bits += fixed(index, 2) if index < 2 else fixed(index + 2, 3)
            coder.byp(bits)
            continue
        bx, by = zorder_xy(start)
        if bx > 0:
            a = mode_for_mpm(xy_zorder(bx - 1, by))
        elif left_modes is not None:
            a = left_modes[by]
        else:
            a = 1
        b = mode_for_mpm(xy_zorder(bx, by - 1)) if by > 0 else 1
        mpms = mpm_list(a, b)
        if index in mpms:
            coder.ctx(CTX["mpm"], 1)
            coder.byp([[0], [1, 0], [1, 1]][mpms.index(index)])
        else:
            coder.ctx(CTX["mpm"], 0)
            coder.byp(fixed(index - sum(1 for m in mpms if m < index), 5))
    if frame["chroma_420"]:
        if ctu["chroma_mode"] == 4:
            coder.ctx(CTX["chroma_mode"], 0)
        else:
            coder.ctx(CTX["chroma_mode"], 1)
            coder.byp(fixed(ctu["chroma_mode"], 2))
    luma_tus = [(start, size) for start, size in cus]
    tu_list = []
    if frame["chroma_420"]:
        tu_list += [("chroma", 8, 0, ctu["cb"]), ("chroma", 8, 1, ctu["cr"])]
    for start, size in luma_tus:
        bx, by = zorder_xy(start)
        levels = [[ctu["luma"][4 * by + y][4 * bx + x] for x in range(size)] for y in range(size)]
        tu_list.append(("luma", size, start, levels))
    for i, (comp, size, tag, levels) in enumerate(tu_list):
        reserve_after = sum(TU_RESERVE[(c, s)] for c, s, _, _ in tu_list[i + 1:])
        coder.chroma_comp = tag if comp == "chroma" else 0
        mts_index = ctu["mts"].get(tag, 0) if comp == "luma" else 0
        coder.residual(levels, size, comp, reserve_after, mts_index)
    right = [mode_for_mpm(xy_zorder(3, y)) for y in range(4)]
    return coder.bins, coder.nctx, right


def fallback_bins(offsets, chroma_420):
    bins = [(CTX["fallback"], 1)]
    for o in offsets[:6 if chroma_420 else 4]:
        bins += [(None, b) for b in fixed(o & 0x1FF, 9)]
    return bins
