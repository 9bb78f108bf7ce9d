#!/usr/bin/env python3
import argparse
import pathlib
import re
import sys

SLOT_CYCLES = 448
GROUP_POSITIONS = 16
STEP_POSITIONS = 4
QUAD_STEP_LATENCY = 16
ENGINE_BANKS = 3

# Last quad to group 0 out of the engine: the step, the end state, the pending flag, the trace
# start and the read on the slot's own turn, then the state chain and the level register.
TRACE_LEAD = QUAD_STEP_LATENCY + 7
TRACE_GROUP_SPACING = 2
READ_LEAD = 3  # pair store read to the first quad of its group
LEVEL_READ_LEAD = 1  # level RAM read to the group out of the engine
QUANT_LATENCY = 4
QUEUE_LEAD = 7  # group out of the engine to the inverse transform, through the coefficient queue
INV4_LEAD = 6  # group out of the engine to bly_inv_xform4
SELECT_LATENCY = 6
CHOICE_TO_QUAD = 3
DELAY_GROUPS = {1: 10, 2: 7}

PATH_16X16, PATH_8X8, PATH_4X4 = 0, 1, 2
PATH_NAMES = ["PATH_16X16", "PATH_8X8", "PATH_4X4"]
# (engine, slot) of feed slot s of each path
FEED_SLOTS = [
    [(0, 0), (0, 1), (1, 0)],
    [(2, 0), (2, 1), (3, 0), (3, 1), (4, 0), (4, 1), (5, 0), (5, 1)],
    [(6, 0), (6, 1), (7, 0), (7, 1), (1, 1)],
]
PATH_WORDS = [48, 72, 48]


def groups_of(log2_size_m2):
    return 1 << (2 * log2_size_m2)


# The former latencies are those of bly_tools_pkg, read from the package so that the two never part.
def former_latencies(root):
    text = (root / "rtl/xform/bly_tools_pkg.sv").read_text()
    values = {}
    for name in ("MTS_FORMER_LEAD", "MTS_FORMER4_LATENCY"):
        match = re.search(rf"localparam int {name} = (\d+);", text)
        if not match:
            raise SystemExit(f"error: no {name} in rtl/xform/bly_tools_pkg.sv")
        values[name] = int(match.group(1))
    return values


# Last residual beat to the first group: the beats of the TU on top of the lead in bly_mts_former.
def former_latency(latencies, log2_size_m2):
    return latencies["MTS_FORMER_LEAD"] + groups_of(log2_size_m2)


def quads_of(log2_size_m2):
    return groups_of(log2_size_m2) * GROUP_POSITIONS // STEP_POSITIONS


def round_to_slot(count, slot):
    return count if count % 2 == slot else count + 1


class Tu:
    def __init__(self, name, path, path_index, log2_size_m2, chroma, request, last_beat, latency):
        self.name = name
        self.path = path
        self.path_index = path_index
        self.log2_size_m2 = log2_size_m2
        self.chroma = chroma
        self.request = request
        self.last_beat = last_beat  # into the former that makes the TU's groups
        self.groups = groups_of(log2_size_m2)
        self.first_group = last_beat + latency
        self.last_group = self.first_group + self.groups - 1
        slots = FEED_SLOTS[path]
        self.feed_slot = path_index % len(slots)
        self.engine, self.slot = slots[self.feed_slot]
        self.choice = self.last_group + SELECT_LATENCY
        self.first_quad = round_to_slot(self.choice + CHOICE_TO_QUAD, self.slot)
        self.last_quad = self.first_quad + 2 * (quads_of(log2_size_m2) - 1)
        self.trace_first = self.last_quad + TRACE_LEAD
        self.trace_last = self.trace_first + TRACE_GROUP_SPACING * (self.groups - 1)
        lead = INV4_LEAD if path == PATH_4X4 else QUEUE_LEAD
        self.inverse = self.trace_last + lead

    # Group g of the scan is presented (8 (groups - 1 - g)) cycles after the first quad.
    def take(self, group):
        return self.first_quad - READ_LEAD + 8 * (self.groups - 1 - group)

    def former_out(self, group):
        return self.last_group - group

    def trace(self, group):
        return self.trace_first + TRACE_GROUP_SPACING * group


# SCHEDULE OF THE WORST CASE
# The large lane's beats enter bly_mts_former at fixed counts, and each 4x4 TU enters
# bly_mts_former4 as one beat.
def build_tus(latencies):
    tus = []
    large = lambda size: former_latency(latencies, size)
    small = latencies["MTS_FORMER4_LATENCY"]
    for m in range(6):
        tus.append(Tu(f"chroma {m}", PATH_8X8, m, 1, 1, 24 + 4 * m, 37 + 4 * m, large(1)))
    for c, (request, last_beat) in enumerate([(24, 73), (49, 89), (74, 108)]):
        tus.append(Tu(f"16x16 candidate {c}", PATH_16X16, c, 2, 0, request, last_beat, large(2)))
    for j in range(12):
        last_beat = 136 + 4 * j if j < 8 else [171, 178, 185, 192][j - 8]
        tus.append(Tu(f"8x8 {j}", PATH_8X8, 6 + j, 1, 0, 99 + 7 * j, last_beat, large(1)))
    for i in range(48):
        tus.append(Tu(f"4x4 {i}", PATH_4X4, i, 0, 0, 48 + 3 * i, 58 + 3 * i, small))
    return tus


# CHECKS
def check(tus):
    errors = []
    notes = []

    def expect(condition, text):
        if not condition:
            errors.append(text)

    by_slot = {}
    for tu in tus:
        by_slot.setdefault((tu.engine, tu.slot), []).append(tu)
        expect(tu.first_quad % 2 == tu.slot, f"{tu.name}: first quad {tu.first_quad} off its turn")
        expect(tu.inverse < SLOT_CYCLES, f"{tu.name}: inverse count {tu.inverse} past the CTU")
        if tu.path == PATH_16X16:
            expect(tu.take(tu.groups - 1) >= tu.choice,
                   f"{tu.name}: pair store read at {tu.take(tu.groups - 1)} before the choice")
            for group in range(tu.groups):
                expect(tu.take(group) > tu.former_out(group),
                       f"{tu.name}: group {group} read before it is written")
        else:
            delay = DELAY_GROUPS[tu.path]
            first_exit = tu.former_out(tu.groups - 1) + delay
            expect(first_exit > tu.choice,
                   f"{tu.name}: delay line exit {first_exit} before the choice at {tu.choice}")
            expect(tu.first_quad > first_exit,
                   f"{tu.name}: first quad {tu.first_quad} before its group leaves the delay line")
        for group in range(tu.groups):
            write = tu.take(group) + 2 + QUANT_LATENCY
            if tu.path != PATH_16X16:
                write = tu.former_out(group) + DELAY_GROUPS[tu.path] + QUANT_LATENCY
            expect(write < tu.trace(group) - LEVEL_READ_LEAD,
                   f"{tu.name}: level RAM group {group} read before it is written")

    # slot spacing, banks and traceback order
    spacing = {0: 10 ** 6, 1: 10 ** 6}
    for key, slot_tus in by_slot.items():
        slot_tus.sort(key=lambda tu: tu.first_quad)
        for index, tu in enumerate(slot_tus):
            if index == 0:
                continue
            previous = slot_tus[index - 1]
            if tu.log2_size_m2 in spacing and previous.log2_size_m2 == tu.log2_size_m2:
                spacing[tu.log2_size_m2] = min(spacing[tu.log2_size_m2],
                                               tu.first_quad - previous.first_quad)
            last_quad = max(other.last_quad for other in slot_tus[:index])
            last_trace = max(other.trace_last for other in slot_tus[:index])
            expect(tu.first_quad > last_quad,
                   f"engine {key[0]} slot {key[1]}: {tu.name} starts before an earlier TU ends")
            # The engine traces the TUs of a slot one at a time in the order they started.
            expect(tu.trace_first > last_trace,
                   f"engine {key[0]} slot {key[1]}: {tu.name} waits for an earlier traceback")
            busy = [other for other in slot_tus[:index] if other.trace_last >= tu.first_quad]
            expect(len(busy) < ENGINE_BANKS,
                   f"engine {key[0]} slot {key[1]}: no free bank for {tu.name}")
            if tu.path != PATH_16X16:
                register_free = last_quad
                first_exit = tu.former_out(tu.groups - 1) + DELAY_GROUPS[tu.path]
                expect(first_exit > register_free,
                       f"{tu.name} overwrites the slot register of an earlier TU")
    expect(spacing[1] >= 34, f"8x8 slot spacing {spacing[1]} below 34")
    expect(spacing[0] >= 14, f"4x4 slot spacing {spacing[0]} below 14")

    # one read per cycle on the pair store
    reads = {}
    for tu in tus:
        if tu.path == PATH_16X16:
            for group in range(tu.groups):
                reads.setdefault(tu.take(group), []).append(f"{tu.name} group {group}")
    for count, users in sorted(reads.items()):
        expect(len(users) == 1, f"pair store read twice at {count}: {', '.join(users)}")

    # one group per cycle on each level path and on each former output
    for path in range(3):
        seen = {}
        outs = {}
        for tu in tus:
            if tu.path != path:
                continue
            for group in range(tu.groups):
                seen.setdefault(tu.trace(group), []).append(f"{tu.name} group {group}")
                outs.setdefault(tu.former_out(group), []).append(f"{tu.name} group {group}")
        for count, users in sorted(seen.items()):
            expect(len(users) == 1,
                   f"{PATH_NAMES[path]} takes two groups at {count}: {', '.join(users)}")
        for count, users in sorted(outs.items()):
            expect(len(users) == 1,
                   f"{PATH_NAMES[path]} receives two former groups at {count}: {', '.join(users)}")
    large = {}
    for tu in tus:
        if tu.path != PATH_4X4:
            for group in range(tu.groups):
                large.setdefault(tu.former_out(group), []).append(tu.name)
    for count, users in sorted(large.items()):
        expect(len(users) == 1, f"large lane former gives two groups at {count}")

    # the ready rule of bly_mts_former: a TU of B' beats ends at least 2B - B' and B' counts
    # after the last beat of the TU of B beats before it
    lane = sorted((tu for tu in tus if tu.path != PATH_4X4), key=lambda tu: tu.last_beat)
    for previous, tu in zip(lane, lane[1:]):
        gap = max(2 * previous.groups - tu.groups, tu.groups)
        expect(tu.last_beat - previous.last_beat >= gap,
               f"{tu.name}: last beat {tu.last_beat} within {gap} of {previous.name}")

    # counts of the chapter Search and decide with every tool
    chapter_inverse = [130, 135, 138, 143, 146, 151, 310, 327, 346]
    chapter_inverse += [229 + 4 * j + (1 if j % 2 == 0 else 0) for j in range(8)]
    chapter_inverse += [264, 271, 278, 285]
    for tu, count in zip(tus, chapter_inverse):
        expect(tu.inverse == count, f"{tu.name}: inverse count {tu.inverse}, chapter {count}")
    expect(tus[6].trace_last == 303, "16x16 candidate 0 does not end its traceback at 303")
    expect((tus[8].trace_first, tus[8].trace_last) == (309, 339),
           "16x16 candidate 2 does not trace back at 309 to 339")
    slot_cycles = sum(2 * quads_of(tu.log2_size_m2) for tu in tus)
    expect(slot_cycles == 1344, f"slot cycles in all {slot_cycles}, chapter 1,344")
    for tu in tus:
        if tu.path != PATH_4X4:
            continue
        i = tu.path_index
        expect(tu.first_quad in (72 + 3 * i, 73 + 3 * i), f"{tu.name}: first quad {tu.first_quad}")
        expect(tu.trace_last <= 126 + 3 * i, f"{tu.name}: last group {tu.trace_last} late")
        if i == 0:
            notes.append(f"4x4 TU 0 leaves the engine at {tu.trace_last}, {126 - tu.trace_last} "
                         "cycles before the chapter's bound of 126")
    return errors, notes, spacing


# OUTPUT
def trace_lists(tus):
    lists = {}
    for path in range(3):
        for parity in range(2):
            order = sorted((tu for tu in tus if tu.path == path and tu.trace_first % 2 == parity),
                           key=lambda tu: tu.trace_first)
            lists[(path, parity)] = order
    return lists


def diagonal(size):
    order = []
    for total in range(2 * size - 1):
        for x in range(size):
            y = total - x
            if 0 <= y < size:
                order.append((x, y))
    return order


def position_class(luma, x, y):
    if x + y < 2:
        return 0
    if not luma:
        return 1
    return 1 if x + y < 5 else 2


def sv_package(tus):
    tu_id = {id(tu): index for index, tu in enumerate(tus)}
    lists = trace_lists(tus)
    trace_max = max(len(order) for order in lists.values())
    inner = diagonal(4)
    lines = [
        "// Generated by tools/gen_decide_table.py from the decide schedule; do not edit.",
        "package bly_decide_table_pkg;",
        "",
        "  import bly_pkg::*;",
        "",
        "  // SIZES",
        f"  localparam int DECIDE_TUS = {len(tus)};",
        "  localparam int DECIDE_TU_W = 7;",
        "  localparam int DECIDE_PATHS = 3;",
        f"  localparam int DECIDE_ENGINES = {1 + max(e for slots in FEED_SLOTS for e, _ in slots)};",
        "  localparam int PATH_INDEX_W = 6;",
        f"  localparam int TRACE_LIST_MAX = {trace_max};",
        f"  localparam int READ_LEAD = {READ_LEAD};",
        f"  localparam int LEVEL_READ_LEAD = {LEVEL_READ_LEAD};",
        f"  localparam int QUANT_LATENCY = {QUANT_LATENCY};",
        f"  localparam int LARGE_DELAY_GROUPS = {DELAY_GROUPS[PATH_8X8]};",
        f"  localparam int SMALL_DELAY_GROUPS = {DELAY_GROUPS[PATH_4X4]};",
        "",
        "  typedef enum logic [1:0] {",
        "    PATH_16X16 = 2'd0,",
        "    PATH_8X8   = 2'd1,",
        "    PATH_4X4   = 2'd2",
        "  } bly_decide_path_e;",
        "",
        "  // One TU of the worst case. Every count is a slot count of the decide stage.",
        "  typedef struct packed {",
        "    logic [1:0]              log2_size_m2;",
        "    logic                    chroma;",
        "    bly_decide_path_e        path;",
        "    logic [PATH_INDEX_W-1:0] path_index;  // TU within its path, in feed order",
        "    logic [2:0]              feed_slot;",
        "    logic [2:0]              engine;",
        "    logic                    slot;",
        "    logic [SLOT_COUNT_W-1:0] request;  // to P0 or P1",
        "    logic [SLOT_COUNT_W-1:0] last_group;  // group 0 out of the five-pair transform",
        "    logic [SLOT_COUNT_W-1:0] choice;",
        "    logic [SLOT_COUNT_W-1:0] first_quad;",
        "    logic [SLOT_COUNT_W-1:0] trace_first;  // group 0 out of the engine",
        "    logic [SLOT_COUNT_W-1:0] trace_last;",
        "    logic [SLOT_COUNT_W-1:0] inverse;  // ready at the inverse transform",
        "  } bly_decide_tu_plan_t;",
        "",
        "  // TU PLAN",
        "  localparam bly_decide_tu_plan_t [DECIDE_TUS-1:0] DECIDE_PLAN = '{",
    ]
    for index in reversed(range(len(tus))):
        tu = tus[index]
        comma = "," if index > 0 else ""
        lines.append(
            f"      '{{log2_size_m2: 2'd{tu.log2_size_m2}, chroma: 1'b{tu.chroma}, "
            f"path: {PATH_NAMES[tu.path]}, path_index: 6'd{tu.path_index}, "
            f"feed_slot: 3'd{tu.feed_slot}, engine: 3'd{tu.engine}, slot: 1'b{tu.slot}, request: 9'd{tu.request}, "
            f"last_group: 9'd{tu.last_group}, choice: 9'd{tu.choice}, "
            f"first_quad: 9'd{tu.first_quad}, trace_first: 9'd{tu.trace_first}, "
            f"trace_last: 9'd{tu.trace_last}, inverse: 9'd{tu.inverse}}}{comma}  // {index}, {tu.name}")
    lines += ["  };", ""]

    lines += ["  // TU OF A PATH INDEX", "  typedef logic [63:0][DECIDE_TU_W-1:0] bly_path_tus_t;", "",
              "  localparam bly_path_tus_t [DECIDE_PATHS-1:0] PATH_TU = '{"]
    rows = []
    for path in reversed(range(3)):
        ids = {tu.path_index: tu_id[id(tu)] for tu in tus if tu.path == path}
        values = [f"7'd{ids.get(index, 0)}" for index in reversed(range(64))]
        rows.append("      '{" + ", ".join(values) + "}")
    lines += [",\n".join(rows), "  };", ""]

    lines += [
        "  // TRACEBACK ORDER",
        "  // The TUs of a path whose groups leave the engines at odd or even counts, by group 0.",
        f"  typedef logic [TRACE_LIST_MAX-1:0][DECIDE_TU_W-1:0] bly_trace_list_t;",
        "",
        "  localparam bly_trace_list_t [DECIDE_PATHS-1:0][1:0] TRACE_LIST = '{",
    ]
    rows = []
    for path in reversed(range(3)):
        pair = []
        for parity in reversed(range(2)):
            order = [tu_id[id(tu)] for tu in lists[(path, parity)]]
            order += [0] * (trace_max - len(order))
            pair.append("'{" + ", ".join(f"7'd{value}" for value in reversed(order)) + "}")
        rows.append("      '{" + ", ".join(pair) + "}")
    lines += [",\n".join(rows), "  };", ""]
    lines += ["  localparam logic [DECIDE_PATHS-1:0][1:0][5:0] TRACE_LIST_LENGTH = '{"]
    rows = []
    for path in reversed(range(3)):
        rows.append("      '{" + ", ".join(f"6'd{len(lists[(path, parity)])}"
                                           for parity in reversed(range(2))) + "}")
    lines += [",\n".join(rows), "  };", ""]

    lines += [
        "  // FEED SLOTS",
        "  localparam logic [DECIDE_PATHS-1:0][3:0] FEED_SLOT_COUNT = '{" +
        ", ".join(f"4'd{len(FEED_SLOTS[path])}" for path in reversed(range(3))) + "};",
        "  localparam logic [DECIDE_PATHS-1:0][7:0][3:0] FEED_SLOT_ENGINE = '{",
    ]
    rows = []
    for path in reversed(range(3)):
        slots = FEED_SLOTS[path] + [(0, 0)] * (8 - len(FEED_SLOTS[path]))
        rows.append("      '{" + ", ".join(f"{{3'd{engine}, 1'b{slot}}}"
                                           for engine, slot in reversed(slots)) + "}")
    lines += [",\n".join(rows), "  };", ""]
    lines += ["  localparam logic [DECIDE_PATHS-1:0][5:0] PATH_TUS = '{" +
              ", ".join(f"6'd{sum(1 for tu in tus if tu.path == path)}"
                        for path in reversed(range(3))) + "};"]
    lines += [f"  localparam logic [DECIDE_PATHS-1:0][6:0] PATH_LEVEL_WORDS = '{{" +
              ", ".join(f"7'd{PATH_WORDS[path]}" for path in reversed(range(3))) + "};", ""]

    lines += [
        "  // GROUP POSITIONS",
        "  // Raster index in the 4x4 group of each scan index, and position class of each scan",
        "  // index by TU size code and group, for luma (0 to 2) and chroma (3).",
        "  localparam logic [15:0][3:0] GROUP_RASTER = '{" +
        ", ".join(f"4'd{4 * y + x}" for x, y in reversed(inner)) + "};",
        "",
        "  localparam logic [3:0][15:0][15:0][1:0] GROUP_CLASS = '{",
    ]
    rows = []
    for code in reversed(range(4)):
        size_code = 1 if code == 3 else code
        luma = code != 3
        grid = diagonal(1 << size_code)
        groups = []
        for group in reversed(range(16)):
            if group < len(grid):
                gx, gy = grid[group]
                values = [position_class(luma, 4 * gx + x, 4 * gy + y) for x, y in inner]
            else:
                values = [0] * 16
            groups.append("'{" + ", ".join(f"2'd{value}" for value in reversed(values)) + "}")
        rows.append("      '{\n        " + ",\n        ".join(groups) + "\n      }")
    lines += [",\n".join(rows), "  };", ""]
    lines += ["endpackage", ""]
    return "\n".join(lines)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", default=".")
    parser.add_argument("--check", action="store_true", help="fail if the generated file is stale")
    parser.add_argument("--list", action="store_true", help="print the counts of every TU")
    args = parser.parse_args()
    root = pathlib.Path(args.root)

    tus = build_tus(former_latencies(root))
    errors, notes, spacing = check(tus)
    if args.list:
        print("tu                   path engine slot request last choice quad trace inverse")
        for tu in tus:
            print(f"{tu.name:<20} {tu.path:>4} {tu.engine:>6} {tu.slot:>4} {tu.request:>7} "
                  f"{tu.last_group:>4} {tu.choice:>6} {tu.first_quad:>4} "
                  f"{tu.trace_first:>3}-{tu.trace_last:<3} {tu.inverse:>5}")
        print(f"least slot spacing: 8x8 {spacing[1]}, 4x4 {spacing[0]}")
    for note in notes:
        print(f"note: {note}")
    for error in errors:
        print(f"error: {error}", file=sys.stderr)
    if errors:
        return 1

    path = root / "rtl/decide/bly_decide_table_pkg.sv"
    text = sv_package(tus)
    if args.check:
        if not path.exists() or path.read_text() != text:
            print(f"stale generated file: {path}", file=sys.stderr)
            return 1
        return 0
    path.write_text(text)
    return 0


if __name__ == "__main__":
    sys.exit(main())
