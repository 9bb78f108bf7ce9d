#!/usr/bin/env python3
import argparse
import random

M64 = (1 << 64) - 1
SLOT = 448
D_READY = 16
R_MIN = 5
T_FLUSH = 64
HEADER_BEATS = 4
SYNC_WORD = 0x53594C42
HEADER_VERSION = 1
CODE_LEAD = 4 * SLOT
RELEASE_MARGIN = 4


# HASHED TEST VALUES (the testbench computes the same functions)
# Frames 30 to 39 and 100 to 199 are flat and spend almost nothing, except two noise CTUs at
# columns 4 and 5 of every even row, and frames 40 to 49 and 200 to 299 are noise that spends far
# above its target. They take the QP to both ends of its range.
FLAT_FRAMES = [*range(30, 40), *range(100, 200)]
NOISE_FRAMES = [*range(40, 50), *range(200, 300)]
NOISE = 0xFFFFFF
# Frames that spend little and never fall back, with complexities of 2^10 to 2^16 and coder
# cycles of 13 to 524, so the load floor binds and CTU k - 3 gives every relief from 0 to 24.
RELIEF_FRAMES = range(300, 310)


def ctu_hash(frame, row, col):
    return ((frame * 7919 + row * 104729 + col * 1299709 + 17) * 2654435761) & M64


def complexity(frame, row, col):
    if frame in RELIEF_FRAMES:
        return 1 << 10 | ((ctu_hash(frame, row, col) >> 16) & 0xFFFF)
    if frame in FLAT_FRAMES:
        return NOISE if row % 2 == 0 and col >= 4 else 0
    if frame in NOISE_FRAMES:
        return NOISE
    h = ctu_hash(frame, row, col)
    return ((h >> 16) & 0xFFFFFF) >> (h & 15)


def bound(frame, row, col):
    if frame in FLAT_FRAMES or frame in RELIEF_FRAMES:
        return 16
    if frame in NOISE_FRAMES:
        return 1500
    return 64 + ((ctu_hash(frame, row, col) >> 32) & 1023)


def fallback(frame, row, col):
    if frame in FLAT_FRAMES or frame in RELIEF_FRAMES:
        return 0
    return int((ctu_hash(frame, row, col) >> 60) & 15 == 0)


def cycles(frame, row, col):
    if frame in FLAT_FRAMES:
        return 13
    if frame in NOISE_FRAMES:
        return 400
    return 13 + ((ctu_hash(frame, row, col) >> 40) & 511)


def bits(frame, row, col):
    if frame in FLAT_FRAMES or frame in RELIEF_FRAMES:
        return 8
    if frame in NOISE_FRAMES:
        return 1400
    return 32 + ((ctu_hash(frame, row, col) >> 48) & 511)


def payload_word(frame, row, index):
    return (frame * 0x9E3779B97F4A7C15 + row * 0xC2B2AE3D27D4EB4F + index * 0x165667B19E3779F9
            + 0x27D4EB2F165667C5) & M64


# FRAME FIGURES
class Frame:
    def __init__(self, number, width, height, depth, chroma, bpp16, base_qp, offset, flags,
                 time_ns):
        self.number = number
        self.width = width
        self.height = height
        self.depth = depth
        self.chroma = chroma
        self.bpp16 = bpp16
        self.base_qp = base_qp
        self.offset = offset
        self.flags = flags  # mip, mts, dq, inter_row in bits 0..3
        self.time_ns = time_ns
        self.cols = (width + 15) // 16
        self.rows = (height + 15) // 16
        self.period = max(self.cols, R_MIN) * SLOT
        budget_bits = bpp16 * 16 * self.cols
        self.slot_beats = HEADER_BEATS + (budget_bits + 63) // 64
        self.budget_bytes = budget_bits // 8
        self.offset_min = (self.cols + 4) * SLOT + T_FLUSH
        self.offset_max = 2 * self.period - self.slot_beats - D_READY
        self.ctx = None
        self.close_edge = None
        self.last_slot_end = None
        self.rows_ready = 0

    def legal(self):
        return self.offset_min <= self.offset <= self.offset_max


# RATE CONTROL
def log2_eighths(value):
    whole = value.bit_length() - 1
    mantissa = value >> (whole - 3) if whole >= 3 else value << (3 - whole)
    return 8 * whole + (mantissa & 7)


def clamp(value, low, high):
    return min(max(value, low), high)


POWER = [256, 279, 304, 332, 362, 395, 431, 470]  # 2^(i/8) in 256ths
OPENING_CTUS = 3
OPENING_STEP = 12
LOAD_LIFT = 7


def load_of(frame, value):
    return ((3 * log2_eighths(value + 1)) >> 2) + (-48 if frame.chroma else -53)


def relief_of(frame, row, k, qps):
    if k < OPENING_CTUS or fallback(frame.number, row, k - 3):
        return 0
    margin = qps[k - 3] - load_of(frame, complexity(frame.number, row, k - 3))
    return clamp(((420 - cycles(frame.number, row, k - 3)) >> 4) - margin, 0, 24)


def estimate_of(frame, value):
    delta = log2_eighths(value + 1) - log2_eighths(frame.bpp16) - 16 * frame.depth
    return -34 + 12 * frame.depth + ((7 * delta) >> 3)


def expected_bits(frame, estimate, qp):
    margin = estimate - qp
    exponent = clamp(margin + (margin >> 3), -64, 16)
    scaled = 16 * frame.bpp16 * POWER[exponent & 7]
    whole = exponent >> 3
    return (scaled << whole) >> 8 if whole >= 0 else scaled >> (8 - whole)


def row_qps(frame, row):
    qp_max = 51 + 12 * frame.depth
    shift = 3 + (frame.bpp16.bit_length() - 1)
    qps = []
    expected = []
    spent = []
    fallbacks = []
    for k in range(frame.cols):
        known = 0
        fallback_count = 0
        if k >= OPENING_CTUS:
            known = sum(spent[:k - 3]) + bound(frame.number, row, k - 3)  # SE(k - 4) + U(k - 3)
            fallback_count = sum(fallbacks[:k - 2])  # F(0) .. F(k - 3)
        in_flight = sum(expected[max(k - 2, 0):k])  # G(k - 2) + G(k - 1), none from the row before
        deviation = known + in_flight - k * 15 * frame.bpp16
        dqb = clamp(deviation >> shift, -12, 24)
        value = complexity(frame.number, row, k)
        line = load_of(frame, value) - relief_of(frame, row, k, qps)
        estimate = max(estimate_of(frame, value), line + LOAD_LIFT)
        qp = clamp(estimate, 0, qp_max) + dqb + 6 * fallback_count
        if k < OPENING_CTUS:
            reference = qps[-1] if k else frame.base_qp
            qp = clamp(qp, reference - OPENING_STEP, reference + OPENING_STEP)
        qp = max(clamp(qp, 0, qp_max), clamp(line, 0, qp_max))
        qps.append(qp)
        expected.append(expected_bits(frame, estimate, qp))
        spent.append(bits(frame.number, row, k))
        fallbacks.append(fallback(frame.number, row, k))
    return qps


# HEADER
def header_beats(frame, row, payload_bytes, late):
    tools = (frame.flags & 0xF) | (frame.chroma << 4)
    beat0 = SYNC_WORD | (frame.number << 32)
    beat1 = frame.time_ns & M64
    beat2 = (row | (payload_bytes << 16) | (row_qps(frame, row)[0] << 32) | (tools << 40)
             | (frame.depth << 48) | (late << 56))
    beat3 = (frame.width | (frame.height << 16) | (frame.bpp16 << 32) | (frame.base_qp << 40)
             | (HEADER_VERSION << 48))
    return [beat0, beat1, beat2, beat3]


def slot_beats_data(frame, row, payload_bytes, late):
    beats = header_beats(frame, row, payload_bytes, late)
    words = (payload_bytes + 7) // 8
    for index in range(frame.slot_beats - HEADER_BEATS):
        if index < words:
            word = payload_word(frame.number, row, index)
            if index == words - 1 and payload_bytes % 8:
                word &= (1 << (8 * (payload_bytes % 8))) - 1
            beats.append(word)
        else:
            beats.append(0)
    return beats


# SCENARIOS
def make_frame(number, width, height, bpp16, base_qp, offset_extra=0, depth=0, flags=0b1000):
    frame = Frame(number, width, height, depth, 1, bpp16, base_qp, 0, flags,
                  0x1000_0000_0000 + number * 33_333_333)
    frame.offset = frame.offset_min + offset_extra
    assert frame.legal(), (width, bpp16, offset_extra)
    return frame


def scenario(name, rng):
    """Returns frames with their start and row ready edges, stall windows and a core reset."""
    plan = []  # (sof_edge, frame, [ready edges], close_edge)
    stalls = []
    reset = None
    if name == "basic":
        frame = make_frame(1, 80, 48, 32, 30)
        start = 100
        readies = [start + 3000 + n * 3000 for n in range(frame.rows)]
        plan.append((start, frame, readies, readies[-1] + 4))
    elif name == "relief":
        frame = make_frame(300, 256, 64, 32, 40, depth=2)
        start = 100
        readies = [start + 3000 + n * 8000 for n in range(frame.rows)]
        plan.append((start, frame, readies, readies[-1] + 4))
    elif name == "late":
        frame = make_frame(2, 96, 64, 24, 28, offset_extra=500)
        start = 100
        readies = [start + 2000 + n * 1500 for n in range(frame.rows)]
        plan.append((start, frame, readies, readies[-1] + 4))
    elif name == "cut":
        frame = make_frame(3, 128, 80, 40, 33, offset_extra=100)
        start = 100
        readies = [start + 4000 + n * 5000 for n in range(frame.rows)]
        plan.append((start, frame, readies, readies[-1] + 4))
        slots = slot_starts_for(plan)
        # stall inside slot 0, on the last beat of slot 1, and across the start of slot 3
        stalls.append((slots[0] + 7, slots[0] + 11))
        stalls.append((slots[1] + frame.slot_beats - 1, slots[1] + frame.slot_beats + 5))
        stalls.append((slots[2] + 20, slots[3] + 2))
    elif name == "boundary":
        # bus free exactly one edge before a slot, and busy exactly at its first edge
        frame = make_frame(8, 64, 96, 16, 29)
        start = 100
        readies = [start + 1000 + n * 3000 for n in range(frame.rows)]
        plan.append((start, frame, readies, readies[-1] + 4))
        slots = slot_starts_for(plan)
        stalls.append((slots[0] + 10, slots[1] - 3))
        stalls.append((slots[2] + 10, slots[3] - 2))
        stalls.append((slots[4] + frame.slot_beats - 1, slots[5] - 2))
    elif name == "frames":
        first = make_frame(4, 320, 32, 48, 26, offset_extra=6000)
        start = 100
        readies = [start + 2000 + n * 6000 for n in range(first.rows)]
        plan.append((start, first, readies, readies[-1] + 4))
        # a narrow frame right behind it, at its longest offset, waits for the wide frame's slots
        second = make_frame(5, 64, 48, 16, 35, offset_extra=796)
        start2 = readies[-1] + 40
        readies2 = [start2 + 600 + n * 700 for n in range(second.rows)]
        plan.append((start2, second, readies2, readies2[-1] + 4))
        # a frame cut in its first row by the next start of frame
        third = make_frame(6, 64, 64, 16, 30)
        start3 = readies2[-1] + 60000
        plan.append((start3, third, [], start3 + 300))
        fourth = make_frame(7, 96, 32, 20, 31, depth=2, flags=0b0101)
        start4 = start3 + 300
        readies4 = [start4 + 2500 + n * 4000 for n in range(fourth.rows)]
        plan.append((start4, fourth, readies4, readies4[-1] + 4))
    elif name == "random":
        number = 10
        edge = 100
        for _ in range(4):
            width = rng.choice([64, 80, 112, 160, 200, 256])
            height = rng.choice([16, 32, 48])
            bpp16 = rng.randint(16, 48)
            frame = make_frame(number, width, height, bpp16, rng.randint(20, 45),
                               offset_extra=rng.randint(0, 300), depth=rng.randint(0, 2),
                               flags=rng.randint(0, 15))
            gap = rng.choice([frame.period - 300, frame.period + 50, frame.period + 2000])
            readies = [edge + 1000 + n * gap for n in range(frame.rows)]
            plan.append((edge, frame, readies, readies[-1] + 4))
            edge = readies[-1] + rng.choice([20, 5000, 40000])
            number += 1
        slots = slot_starts_for(plan)
        for _ in range(3):
            slot = rng.choice(slots)
            begin = slot + rng.randint(0, 40)
            stalls.append((begin, begin + rng.randint(0, 6)))
    elif name == "extremes":
        # rows back to back, flat frames from a low base QP and noise frames from a high one
        edge = 100
        for number, width, depth, bpp16, base_qp in ((30, 96, 0, 16, 30), (31, 96, 2, 48, 5),
                                                     (40, 128, 0, 16, 45), (41, 128, 2, 40, 75)):
            frame = make_frame(number, width, 64, bpp16, base_qp, depth=depth)
            readies = [edge + 1000 + n * frame.period for n in range(frame.rows)]
            plan.append((edge, frame, readies, readies[-1] + 4))
            edge = readies[-1] + 40000
    elif name == "bases":
        # one-row frames from the lowest and highest 12 base QPs of every depth
        edge = 100
        number = {"flat": 100, "noise": 200}
        for depth in range(3):
            qp_max = 51 + 12 * depth
            for base_qp in [*range(12), *range(qp_max - 11, qp_max + 1)]:
                for kind in ("flat", "noise"):
                    frame = make_frame(number[kind], 96, 16, 32, base_qp, depth=depth)
                    number[kind] += 1
                    plan.append((edge, frame, [edge + 1000], edge + 1004))
                    edge += 12000
    elif name == "reset":
        # a core reset in the middle of a slot abandons the frame, and the next one starts clean
        frame = make_frame(20, 128, 64, 32, 30)
        start = 100
        readies = [start + 2000 + n * 4000 for n in range(frame.rows)]
        plan.append((start, frame, readies, None))
        slots = slot_starts_for(plan)
        assert_edge = slots[1] + 30
        plan[0] = (start, frame, [ready for ready in readies if ready + 5 < assert_edge], None)
        reset = (assert_edge, assert_edge + 12)
        after = make_frame(21, 96, 32, 24, 34)
        start2 = assert_edge + 200
        readies2 = [start2 + 1500 + n * 3000 for n in range(after.rows)]
        plan.append((start2, after, readies2, readies2[-1] + 4))
    else:
        raise SystemExit(f"unknown scenario {name}")
    return plan, sorted(stalls), reset


def row_schedule(plan):
    """Row start and slot start of every row, in start order."""
    rows = []
    for _, frame, readies, _ in plan:
        for row, ready in enumerate(readies):
            rows.append((ready, frame, row))
    rows.sort(key=lambda item: item[0])
    schedule = []
    for ready, frame, row in rows:
        terms = [ready + D_READY]
        if schedule:
            prev = schedule[-1]
            terms.append(prev["start"] + prev["frame"].period)
            terms.append(prev["slot_end"] - frame.offset)
        if len(schedule) >= 2:
            terms.append(schedule[-2]["slot_end"] - CODE_LEAD)
        start = max(terms)
        slot_start = start + frame.offset
        schedule.append({
            "frame": frame, "row": row, "ready": ready, "start": start,
            "late": int(start > ready + D_READY), "slot_start": slot_start,
            "slot_end": slot_start + frame.slot_beats
        })
    return schedule


def slot_starts_for(plan):
    return [entry["slot_start"] for entry in row_schedule(plan)]


def frame_done_edge(frame, schedule):
    ends = [entry["slot_end"] for entry in schedule if entry["frame"] is frame]
    if frame.close_edge is None:
        return None
    return max([frame.close_edge] + ends)


def bus(schedule, stalls, payloads):
    """Transfers on m_slice and the event counts, from the cut and drop rules."""
    def ready_at(edge):
        return not any(lo <= edge <= hi for lo, hi in stalls)

    transfers = []
    counts = {"sent": 0, "cut": 0, "dropped": 0, "last_stall": 0}
    free_after = -1  # last edge at which a beat of an earlier slot is transferred
    for entry in schedule:
        frame = entry["frame"]
        start = entry["slot_start"]
        if free_after >= start:
            counts["dropped"] += 1
            continue
        counts["sent"] += 1
        beats = slot_beats_data(frame, entry["row"], payloads[(frame.number, entry["row"])],
                                entry["late"])
        edge = start
        for index, data in enumerate(beats):
            last = index == len(beats) - 1
            user = 1 if index == 0 else 0
            if ready_at(edge):
                transfers.append((edge, data, int(last), user))
                free_after = edge
                edge += 1
                continue
            while not ready_at(edge):
                edge += 1
            transfers.append((edge, data, int(last), user))
            free_after = edge
            if last:
                counts["last_stall"] += 1
            else:
                counts["cut"] += 1
                edge += 1
                while not ready_at(edge):
                    edge += 1
                transfers.append((edge, 0, 1, 2))
                free_after = edge
            break
    return transfers, counts


def allocate(plan, schedule):
    """Frame context entries, with a guard band around every release."""
    ends = {}
    for entry in schedule:
        key = entry["frame"].number
        ends[key] = max(ends.get(key, 0), entry["slot_end"])
    used = {}
    for sof, frame, _, close in plan:
        frame.close_edge = close
        # An entry released in the cycle of a start of frame is not free for it.
        for ctx in list(used):
            if used[ctx].close_edge is None:
                continue
            done = max(used[ctx].close_edge, ends.get(used[ctx].number, 0))
            if sof > done + RELEASE_MARGIN:
                del used[ctx]
            elif sof > done:
                raise SystemExit("scenario puts a start of frame next to a release")
        free = [ctx for ctx in (0, 1) if ctx not in used]
        if not free:
            raise SystemExit("scenario has no free frame context")
        frame.ctx = free[0]
        used[frame.ctx] = frame


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--scenario", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--stim", required=True)
    parser.add_argument("--expect", required=True)
    args = parser.parse_args()
    rng = random.Random(args.seed)

    plan, stalls, reset = scenario(args.scenario, rng)
    payloads = {}
    for _, frame, readies, _ in plan:
        for row in range(len(readies)):
            payloads[(frame.number, row)] = rng.randint(0, frame.budget_bytes)

    # A core reset splits the run in two epochs that share no state.
    if reset:
        epochs = [([item for item in plan if item[0] < reset[0]], reset[0]),
                  ([item for item in plan if item[0] > reset[1]], None)]
        assert not stalls
    else:
        epochs = [(plan, None)]
    transfers = []
    counts = {"sent": 0, "cut": 0, "dropped": 0, "last_stall": 0, "late": 0, "frame_done": 0}
    schedules = []
    for epoch_plan, cutoff in epochs:
        schedule = row_schedule(epoch_plan)
        allocate(epoch_plan, schedule)
        epoch_transfers, epoch_counts = bus(schedule, stalls, payloads)
        if cutoff is None:
            transfers += epoch_transfers
            for name, value in epoch_counts.items():
                counts[name] += value
            counts["late"] += sum(entry["late"] for entry in schedule)
            counts["frame_done"] += len(epoch_plan)
        else:
            transfers += [item for item in epoch_transfers if item[0] <= cutoff]
            counts["sent"] += sum(1 for entry in schedule if entry["slot_start"] <= cutoff)
            counts["late"] += sum(entry["late"] for entry in schedule
                                  if entry["start"] + 1 <= cutoff)
            for _, frame, _, _ in epoch_plan:
                done = frame_done_edge(frame, schedule)
                if done is not None and done + RELEASE_MARGIN < cutoff:
                    counts["frame_done"] += 1
        schedules.append(schedule)
    last_edge = max([t[0] for t in transfers]
                    + [entry["slot_end"] for schedule in schedules for entry in schedule]
                    + [close for _, _, _, close in plan if close is not None]) + 2000

    events = []
    for sof, frame, readies, close in plan:
        events.append((sof, 0, f"frame {sof} {frame.ctx} {frame.width} {frame.height} "
                       f"{frame.depth} {frame.chroma} {frame.bpp16} {frame.base_qp} "
                       f"{frame.offset} {frame.flags} {frame.number} {frame.time_ns:x}"))
        for row, ready in enumerate(readies):
            events.append((ready, 1, f"ready {ready} {frame.ctx} {row}"))
            events.append((0, 0, f"payload {frame.number} {row} "
                           f"{payloads[(frame.number, row)]}"))
        if close is not None:
            events.append((close, 2, f"close {close} {frame.ctx} {len(readies)}"))
    for lo, hi in stalls:
        events.append((lo, 3, f"stall {lo} {hi}"))
    if reset:
        events.append((reset[0], 3, f"reset {reset[0]} {reset[1]}"))
    events.append((last_edge, 4, f"end {last_edge}"))
    events.sort(key=lambda item: (item[0], item[1]))
    with open(args.stim, "w") as stim:
        for _, _, line in events:
            stim.write(line + "\n")

    with open(args.expect, "w") as expect:
        for edge, data, last, user in transfers:
            expect.write(f"beat {edge} {data:016x} {last} {user}\n")
        for schedule in schedules:
            for entry in schedule:
                frame = entry["frame"]
                for col, qp in enumerate(row_qps(frame, entry["row"])):
                    expect.write(f"qp {frame.number} {entry['row']} {col} {qp}\n")
        for name in ("sent", "cut", "dropped", "last_stall", "late", "frame_done"):
            expect.write(f"count {name} {counts[name]}\n")


if __name__ == "__main__":
    main()
