#!/usr/bin/env python3
import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parent))
import bly_gen_images  # noqa: E402

DEPTHS = (8, 10, 12)
BPP16 = 32
RD_TARGET = 4.0
FILL_TARGET = 95.0
MIP_TABLE_BYTES = 5120
TOOL_SETS = {
    "every tool": ["-t", "15", "-M", "-T", "-D"],
    "first release": ["-t", "0"],
}


def manifest(path):
    for line in path.read_text().splitlines():
        fields = line.split("#")[0].split()
        if fields:
            yield fields[0], fields[1], *(int(value) for value in fields[2:6])


# The seeded table of the top-level testbench with seed 1, as long as no fitted weights exist.
def seeded_mip_table():
    state = 0x2545F491 ^ 1
    table = bytearray(MIP_TABLE_BYTES)
    for index in range(MIP_TABLE_BYTES):
        state = (state * 1664525 + 1013904223) & 0xFFFFFFFF
        table[index] = state >> 24
    return bytes(table)


def write_raw(path, planes):
    with path.open("wb") as raw:
        for plane in planes:
            raw.write(plane.astype("<u2").tobytes())


def encode(model, work, table, name, pattern, width, height, depth, seed, exhaustive, tools,
           monochrome):
    stem = f"{name}_at_{depth}"
    raw = work / f"{stem}.raw"
    planes = bly_gen_images.make(pattern, width, height, depth, seed)
    write_raw(raw, planes[:1] if monochrome else planes)
    # QP' 32 at 8 bits and the same step size at the other depths
    command = [model, "-w", str(width), "-h", str(height), "-d", str(depth), "-b", str(BPP16),
               "-q", str(32 + 6 * (depth - 8)), *TOOL_SETS[tools], "-I", "-W", str(table)]
    if exhaustive:
        command.append("-x")
    if monochrome:
        command.append("-m")
    command += [str(raw), str(work / f"{stem}_{tools}.slices")]
    result = subprocess.run(command, capture_output=True, text=True)
    if result.returncode != 0:
        raise RuntimeError(f"{stem}: model failed: {result.stderr.strip()}")
    text = result.stdout
    fill = re.search(r"^rows (\d+) slot \d+ bytes payload (\d+) of (\d+) bytes", text, re.M)
    largest = re.search(r"^largest slice (\d+) of (\d+) bytes", text, re.M)
    cost = re.search(r"exhaustive search \((\d+) against (\d+)\)", text)
    if not fill or not largest or (exhaustive and not cost):
        raise RuntimeError(f"{stem}: unparsed model output: {text.strip()}")
    return {
        "name": stem,
        "rows": int(fill[1]),
        "payload": int(fill[2]),
        "budget": int(fill[3]),
        "largest": int(largest[1]),
        "slice_budget": int(largest[2]),
        "cost": int(cost[1]) if cost else 0,
        "reference": int(cost[2]) if cost else 0,
    }


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("measure", choices=("rd-cost", "slot-fill"))
    parser.add_argument("--model", required=True)
    parser.add_argument("--manifest", type=pathlib.Path, required=True)
    parser.add_argument("--work", type=pathlib.Path, required=True)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--monochrome", action="store_true", help="code the luma planes as 4:0:0")
    arguments = parser.parse_args()
    arguments.work.mkdir(parents=True, exist_ok=True)
    table = arguments.work / "mip_table.bin"
    table.write_bytes(seeded_mip_table())

    exhaustive = arguments.measure == "rd-cost"
    jobs = [(name, pattern, width, height, depth, seed)
            for name, pattern, width, height, _, seed in manifest(arguments.manifest)
            for depth in DEPTHS]
    if not jobs:
        sys.exit("no image in the manifest")

    def run(tools):
        with concurrent.futures.ThreadPoolExecutor(max_workers=arguments.jobs) as pool:
            return list(pool.map(
                lambda job: encode(arguments.model, arguments.work, table, *job, exhaustive,
                                   tools, arguments.monochrome), jobs))

    if exhaustive:
        results = run("every tool")
        print(f"{'image':<28} {'decisions':>16} {'exhaustive':>16} {'above':>8}")
        for item in results:
            print(f"{item['name']:<28} {item['cost']:>16} {item['reference']:>16} "
                  f"{100.0 * (item['cost'] / item['reference'] - 1):7.2f}%")
        # Costs grow sixteenfold with every two bits of depth, so each picture is weighted by its own
        # ratio rather than by its cost.
        above = 100.0 * (np.mean([item["cost"] / item["reference"] for item in results]) - 1)
        met = above <= RD_TARGET
        print(f"BLY_MEASURE mean RD cost {above:.2f}% above the exhaustive search over "
              f"{len(results)} pictures, target {RD_TARGET:.0f}%, {'met' if met else 'missed'}")
    else:
        # The stages run the first-release tools until every tool reaches them, so the fill is
        # taken with both sets and the target must hold for each.
        met = True
        for tools in TOOL_SETS:
            results = run(tools)
            print(f"{'image, ' + tools:<28} {'fill':>8} {'largest slice':>20}")
            fills = []
            over = 0
            worst = 0.0
            for item in results:
                slot_fill = item["payload"] / item["budget"]
                fills += [slot_fill] * item["rows"]
                worst = max(worst, item["largest"] / item["slice_budget"])
                over += item["largest"] > item["slice_budget"]
                print(f"{item['name']:<28} {100.0 * slot_fill:7.1f}% "
                      f"{item['largest']:>8} of {item['slice_budget']:>6} bytes")
            mean = 100.0 * np.mean(fills)
            met_here = mean >= FILL_TARGET and over == 0
            met = met and met_here
            chroma = "4:0:0" if arguments.monochrome else "4:2:0"
            print(f"BLY_MEASURE {tools}, {chroma}: mean slot fill {mean:.1f}% over {len(fills)} "
                  f"slots at {BPP16} sixteenths per pixel, largest slice {100.0 * worst:.1f}% of "
                  f"its budget, {over} pictures with a slice over budget, target {FILL_TARGET:.0f}% "
                  f"and none over, {'met' if met_here else 'missed'}")
            print()
    return 0 if met else 1


if __name__ == "__main__":
    sys.exit(main())
