#!/usr/bin/env python3
import argparse
import collections
import concurrent.futures
import pathlib
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import bly_gen_images  # noqa: E402
import bly_measure  # noqa: E402

ROOT = pathlib.Path(__file__).resolve().parents[2]
REPORT = pathlib.Path(__file__).resolve().parent / "bly_floor_fit.txt"
LOAD_AIM = 420
C_MAX = 440
CONTEXT_BIN_LIMIT = 768
OUT_OF_REACH = -200
TOOL_SETS = {**bly_measure.TOOL_SETS, "stages": ["-t", "25"]}
CTU_LINE = re.compile(r"^row (\d+) col (\d+) qp (\d+) fallback (\d+) .* bins (\d+) bypass \d+ "
                      r"cycles (\d+) switch \d+ complexity (\d+)$", re.M)


def log2_eighths(value):
    whole = value.bit_length() - 1
    mantissa = value >> (whole - 3) if whole >= 3 else value << (3 - whole)
    return 8 * whole + (mantissa & 7)


# The rc_floor stimulus of the testbench: flat CTU columns at mid level, then uniform noise.
def flat_noise(width, height, depth, flat_columns, amplitude, seed):
    state = (0x165667B1 ^ seed) & 0xFFFFFFFF
    middle = 1 << (depth - 1)
    planes = []
    for component in range(3):
        plane_width = width if component == 0 else width // 2
        plane_height = height if component == 0 else height // 2
        flat_width = flat_columns * (16 if component == 0 else 8)
        plane = np.zeros((plane_height, plane_width), dtype=np.uint16)
        for y in range(plane_height):
            for x in range(plane_width):
                state ^= (state << 13) & 0xFFFFFFFF
                state ^= state >> 17
                state ^= (state << 5) & 0xFFFFFFFF
                offset = state % (2 * amplitude + 1) - amplitude
                plane[y, x] = middle if x < flat_width else middle + offset
        planes.append(plane)
    return planes


def fit_set(manifest):
    for name, pattern, width, height, _, seed in bly_measure.manifest(manifest):
        for depth in (8, 10, 12):
            planes = bly_gen_images.make(pattern, width, height, depth, seed)
            for bpp16 in (16, 32, 48):
                yield f"{name}_at_{depth}_{bpp16}", planes, width, height, depth, bpp16
    for width in (256, 640):
        for depth in (8, 10, 12):
            for amplitude in (2, 4, 6, 10, 16):
                planes = flat_noise(width, 32, depth, 3, amplitude, 1)
                yield f"rc_floor_{width}_{depth}_{amplitude}", planes, width, 32, depth, 32


def build_model(work, defines):
    binary = work / ("bly_venc_model" + "".join(defines))
    sources = sorted(str(path) for path in (ROOT / "dv/model").glob("*.c"))
    subprocess.run(["gcc", "-O2", "-std=gnu11", f"-I{ROOT / 'dv/model'}", *defines, "-o",
                    str(binary), *sources, "-lm"], check=True)
    return binary


def encode(model, work, table, job, monochrome, tools):
    name, planes, width, height, depth, bpp16 = job
    stem = f"{name}_{'400' if monochrome else '420'}_{tools.replace(' ', '_')}"
    raw = work / f"{stem}.raw"
    bly_measure.write_raw(raw, planes[:1] if monochrome else planes)
    command = [str(model), "-w", str(width), "-h", str(height), "-d", str(depth), "-b",
               str(bpp16), "-q", str(32 + 6 * (depth - 8)), *TOOL_SETS[tools], "-I", "-W",
               str(table), "-v"]
    if monochrome:
        command.append("-m")
    command += [str(raw), str(work / f"{stem}.slices")]
    text = subprocess.run(command, capture_output=True, text=True, check=True).stdout
    ctus = [tuple(int(value) for value in match.groups()) for match in CTU_LINE.finditer(text)]
    columns = (width + 15) // 16
    if len(ctus) != columns * ((height + 15) // 16):
        raise RuntimeError(f"{stem}: unparsed model output")
    return stem, ctus


def run_all(model, work, table, jobs):
    tasks = [(job, monochrome, tools) for job in jobs for monochrome in (False, True)
             for tools in TOOL_SETS]
    with concurrent.futures.ThreadPoolExecutor(max_workers=8) as pool:
        results = list(pool.map(lambda task: encode(model, work, table, *task), tasks))
    return [(task[1], result) for task, result in zip(tasks, results)]


def fallbacks(label, results):
    causes = collections.Counter()
    worst_slice = collections.Counter()
    largest_kept = 0
    total = 0
    for _, (stem, ctus) in results:
        per_slice = collections.Counter()
        total += len(ctus)
        for row, _, _, fallback, context_bins, cycles, _ in ctus:
            if fallback:
                cause = ("coder cycles" if cycles > C_MAX else
                         "context bins" if context_bins > CONTEXT_BIN_LIMIT else "budget")
                causes[cause] += 1
                per_slice[row] += 1
            else:
                largest_kept = max(largest_kept, cycles)
        group = "rc_floor" if stem.startswith("rc_floor") else "images"
        worst_slice[group] = max(worst_slice[group], max(per_slice.values(), default=0))
    return [f"{label}: {sum(causes.values())} fallback CTUs of {total} in {len(results)} frames, "
            f"{causes['coder cycles']} for coder cycles, {causes['context bins']} for context "
            f"bins, {causes['budget']} for budget",
            f"  most fallbacks in one slice: images {worst_slice['images']}, "
            f"rc_floor stimulus {worst_slice['rc_floor']}",
            f"  largest coder cycles of a normal CTU: {largest_kept}"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--manifest", type=pathlib.Path,
                        default=ROOT / "dv/tests/cases/images.txt")
    arguments = parser.parse_args()
    arguments.work.mkdir(parents=True, exist_ok=True)
    table = arguments.work / "mip_table.bin"
    table.write_bytes(bly_measure.seeded_mip_table())
    jobs = list(fit_set(arguments.manifest))
    lines = ["Generated by dv/tools/bly_fit_floor.py. Do not edit.", ""]

    # Coder load against the load margin, with the floor out of reach
    free = build_model(arguments.work, [f"-DRATE_FLOOR_ANCHOR_420={OUT_OF_REACH}",
                                        f"-DRATE_FLOOR_ANCHOR_400={OUT_OF_REACH}"])
    anchors = {}
    for monochrome, label in ((False, "4:2:0"), (True, "4:0:0")):
        highest = collections.defaultdict(int)
        for is_monochrome, (_, ctus) in run_all(free, arguments.work, table, jobs):
            if is_monochrome != monochrome:
                continue
            for _, _, qp, _, _, cycles, complexity in ctus:
                margin = qp - (3 * log2_eighths(complexity + 1)) // 4
                highest[margin] = max(highest[margin], cycles)
        anchor = min(margin for margin in highest
                     if all(highest[above] <= LOAD_AIM for above in highest if above >= margin))
        anchors[label] = anchor
        lines.append(f"{label}: largest coder cycles by load margin QP - floor(3 L / 4), "
                     f"without the floor")
        for margin in range(-60, -43):
            if margin in highest:
                lines.append(f"  {margin:4d} {highest[margin]:4d}")
        lines.append(f"  anchor {anchor}, the lowest with no CTU above {LOAD_AIM} cycles at or "
                     f"above it")
        lines.append("")

    # Fallbacks without the line and with the fitted anchors
    fitted = build_model(arguments.work, [f"-DRATE_FLOOR_ANCHOR_420={anchors['4:2:0']}",
                                          f"-DRATE_FLOOR_ANCHOR_400={anchors['4:0:0']}"])
    for label, model in (("without the load line", free), ("with the anchors", fitted)):
        lines += fallbacks(label, run_all(model, arguments.work, table, jobs))
    REPORT.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    return 0


if __name__ == "__main__":
    sys.exit(main())
