#!/usr/bin/env python3
"""Stimulus and expected results for the input unit testbench.

The expected CTU contents follow the input rules of the specification: short lines are
repeated from their last stored sample, long lines are trimmed, samples are clipped to the bit
depth, and the picture is padded to whole CTUs by repeating its last column and last line.
"""

import argparse
import random

DEPTH_BITS = {0: 8, 1: 10, 2: 12}
CHROMA_LEAD = 4


class Frame:
    def __init__(self, rng, width, height, depth, chroma_420, grant=True, fast=False,
                 short_after=None, extra_lines=0, chroma_lead=0, defects=True,
                 reset_after=None, reset_in_line=None):
        self.width = width
        self.height = height
        self.depth = depth
        self.chroma_420 = chroma_420
        self.grant = grant
        self.fast = fast
        self.short_after = short_after  # luma lines sent before the next frame starts
        self.reset_after = reset_after  # luma lines sent before a core reset
        self.reset_in_line = reset_in_line  # line and beat of a reset inside a line
        self.extra_lines = extra_lines
        self.chroma_lead = chroma_lead
        self.cols = (width + 15) // 16
        self.rows = (height + 15) // 16
        top = (1 << DEPTH_BITS[depth]) - 1
        beats = (width + 1) // 2

        def sample():
            value = rng.randrange(top + 1)
            if rng.random() < 0.02:
                value = rng.randrange(1 << 16)  # bits 15:12 ignored, then clipped
            return value

        def line_beats(first):
            count = beats
            if defects and not first and rng.random() < 0.1:
                count = rng.randrange(1, beats)
            elif defects and not first and rng.random() < 0.1:
                count = beats + rng.randrange(1, 9)
            return [(sample(), sample()) for _ in range(count)]

        self.luma = [line_beats(y == 0) for y in range(height + extra_lines)]
        chroma_lines = (height + 1) // 2 + (extra_lines + 1) // 2
        self.chroma = [line_beats(y == 0) for y in range(chroma_lines)]


def clip(value, depth):
    return min(value & 0xFFF, (1 << DEPTH_BITS[depth]) - 1)


def padded_planes(frame, luma_lines, chroma_lines):
    """Padded luma, Cb and Cr planes of the lines that were stored."""
    width_pad = frame.cols * 16
    height_pad = frame.rows * 16

    luma = []
    for y in range(min(luma_lines, frame.height)):
        samples = [clip(s, frame.depth) for beat in frame.luma[y] for s in beat]
        samples = samples[:min(len(samples), frame.width)]
        samples += [samples[-1]] * (width_pad - len(samples))
        luma.append(samples)
    while len(luma) < height_pad:
        luma.append(list(luma[-1]))

    cb, cr = [], []
    chroma_width = (frame.width + 1) // 2
    for y in range(min(chroma_lines, (frame.height + 1) // 2)):
        beats = frame.chroma[y][:chroma_width]
        row_cb = [clip(b[0], frame.depth) for b in beats]
        row_cr = [clip(b[1], frame.depth) for b in beats]
        row_cb += [row_cb[-1]] * (width_pad // 2 - len(row_cb))
        row_cr += [row_cr[-1]] * (width_pad // 2 - len(row_cr))
        cb.append(row_cb)
        cr.append(row_cr)
    if cb:
        while len(cb) < height_pad // 2:
            cb.append(list(cb[-1]))
            cr.append(list(cr[-1]))
    return luma, cb, cr


def ctu_record(frame, luma, cb, cr, row, col):
    values = []
    for y in range(16):
        values += luma[row * 16 + y][col * 16:col * 16 + 16]
    for plane in (cb, cr):
        for y in range(8):
            if plane:
                values += plane[row * 8 + y][col * 8:col * 8 + 8]
            else:
                values += [None] * 8
    for y in range(16):
        x = col * 16 - 1 if col > 0 else 0
        values.append(luma[row * 16 + y][x])
    for plane in (cb, cr):
        for y in range(8):
            x = col * 8 - 1 if col > 0 else 0
            values.append(plane[row * 8 + y][x] if plane else None)
    return values


def build(seed):
    rng = random.Random(seed)
    frames = [
        Frame(rng, 70, 40, 1, True),
        Frame(rng, 64, 32, 0, True, chroma_lead=2),
        Frame(rng, 96, 36, 2, False),
        Frame(rng, 81, 48, 1, True, short_after=20),
        Frame(rng, 64, 33, 2, True, extra_lines=3),
        Frame(rng, 72, 32, 0, True, grant=False),
        Frame(rng, 100, 17, 1, True, chroma_lead=4),
        Frame(rng, 80, 48, 1, True, reset_after=21),
        Frame(rng, 64, 32, 2, True, chroma_lead=6),
        Frame(rng, 80, 48, 2, True, defects=False, reset_in_line=(29, 5)),
        Frame(rng, 80, 48, 0, True, fast=True, defects=False),
        Frame(rng, 64, 16, 2, True),
    ]
    head = frames[:10]
    rng.shuffle(head)
    return rng, head + frames[10:]


def beat_text(line):
    return " ".join("%x" % (a | b << 16) for a, b in line)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--seed", type=int, required=True)
    parser.add_argument("--stimulus", required=True)
    parser.add_argument("--expected", required=True)
    args = parser.parse_args()

    rng, frames = build(args.seed)
    events = dict(line_short=0, line_long=0, beat_without_sof=0, frame_short=0,
                  frame_long_line=0, overrun=0)
    stimulus = []
    expected = []

    # STRAY LINES BEFORE THE FIRST START OF FRAME
    stray = [[(rng.randrange(256), rng.randrange(256)) for _ in range(20)] for _ in range(2)]
    stimulus += ["pair 0 0 0 20 20 40", beat_text(stray[0]), beat_text(stray[1])]
    events["beat_without_sof"] += 2

    ctx = 0
    mono = False
    for frame in frames:
        beats_needed = (frame.width + 1) // 2
        stimulus.append("frame %d %d %d %d %d %d %d %d" % (
            frame.grant, frame.width, frame.height, frame.depth, frame.chroma_420,
            frame.cols, frame.rows, frame.fast))

        # STIMULUS
        luma_count = len(frame.luma) if frame.short_after is None else frame.short_after
        gap = 2 if frame.fast else 150
        chroma_sent = []
        for y in range(luma_count):
            chroma = []
            if y % 2 == 0 and y // 2 < len(frame.chroma):
                if frame.chroma_420 or y < frame.height - 2:
                    chroma = frame.chroma[y // 2]
                    chroma_sent.append(y // 2)
            lead = frame.chroma_lead if y == 0 else 0
            if frame.reset_in_line is not None and y == frame.reset_in_line[0]:
                stimulus.append("resetbeat %d" % frame.reset_in_line[1])
            stimulus.append("pair %d %d %d %d %d %d" % (
                int(y == 0), int(y == 0 and bool(chroma)), lead, len(frame.luma[y]),
                len(chroma), gap))
            stimulus.append(beat_text(frame.luma[y]))
            if chroma:
                stimulus.append(beat_text(chroma))
            if frame.reset_after is not None and y == frame.reset_after - 1:
                stimulus.append("reset")

        if not frame.grant:
            events["beat_without_sof"] += luma_count
            if not mono:
                events["beat_without_sof"] += len(chroma_sent)
            continue
        mono = not frame.chroma_420
        if mono:
            chroma_sent = []

        # A chroma marker too far ahead pairs with nothing, so no row of the frame becomes
        # ready and the next start of frame closes it as short.
        if frame.chroma_lead > CHROMA_LEAD:
            events["beat_without_sof"] += len(chroma_sent)
            events["frame_short"] += 1
            for y in range(min(luma_count, frame.height)):
                if len(frame.luma[y]) < beats_needed:
                    events["line_short"] += 1
                elif len(frame.luma[y]) > beats_needed:
                    events["line_long"] += 1
            expected.append("close %d 0" % ctx)
            ctx ^= 1
            continue

        # LINES STORED AND ROWS MADE READY
        # A core reset abandons the frame without a close, and the lines after it have no
        # start of frame.
        chroma_height = (frame.height + 1) // 2
        if frame.reset_in_line is not None:
            # The rest of the interrupted line arrives after the reset as a line of its own.
            line = frame.reset_in_line[0]
            before = [c for c in chroma_sent if 2 * c < line]
            events["beat_without_sof"] += luma_count - line
            events["beat_without_sof"] += len(chroma_sent) - len(before)
            chroma_sent = before
            luma_count = line
        if frame.reset_after is not None:
            before = [c for c in chroma_sent if 2 * c < frame.reset_after]
            events["beat_without_sof"] += luma_count - frame.reset_after
            events["beat_without_sof"] += len(chroma_sent) - len(before)
            chroma_sent = before
            luma_count = frame.reset_after
        stored_luma = min(luma_count, frame.height)
        stored_chroma = min(len(chroma_sent), chroma_height)
        if stored_luma == frame.height:
            rows_done = frame.rows
        else:
            rows_done = stored_luma // 16
        if frame.fast:
            rows_done = 2
            stored_luma = 32
            stored_chroma = 16
            events["overrun"] += 1
            events["frame_short"] += 1
            events["beat_without_sof"] += (luma_count - 32) + (len(chroma_sent) - 16)
        else:
            events["frame_long_line"] += max(0, luma_count - frame.height)
            events["frame_long_line"] += max(0, len(chroma_sent) - chroma_height)
        if frame.short_after is not None:
            events["frame_short"] += 1

        # LINE CHECKS
        for y in range(stored_luma):
            if len(frame.luma[y]) < beats_needed:
                events["line_short"] += 1
            elif len(frame.luma[y]) > beats_needed:
                events["line_long"] += 1
        for y in range(stored_chroma):
            if len(frame.chroma[y]) < beats_needed:
                events["line_short"] += 1
            elif len(frame.chroma[y]) > beats_needed:
                events["line_long"] += 1

        # CTU CONTENTS
        luma, cb, cr = padded_planes(frame, stored_luma, stored_chroma)
        for row in range(rows_done):
            expected.append("ready %d %d" % (row, ctx))
        reset = frame.reset_after is not None or frame.reset_in_line is not None
        if not reset:
            expected.append("close %d %d" % (ctx, rows_done))
        for row in range(rows_done):
            for col in range(frame.cols):
                values = ctu_record(frame, luma, cb, cr, row, col)
                expected.append("ctu %d %d %d " % (ctx, row, col) +
                                " ".join("x" if v is None else "%x" % v for v in values))
        ctx ^= 1
        if reset:
            ctx = 0
            mono = False

    stimulus.append("end")
    expected.append("events %d %d %d %d %d %d" % (
        events["line_short"], events["line_long"], events["beat_without_sof"],
        events["frame_short"], events["frame_long_line"], events["overrun"]))
    expected.append("end")
    with open(args.stimulus, "w") as handle:
        handle.write("\n".join(stimulus) + "\n")
    with open(args.expected, "w") as handle:
        handle.write("\n".join(expected) + "\n")


if __name__ == "__main__":
    main()
