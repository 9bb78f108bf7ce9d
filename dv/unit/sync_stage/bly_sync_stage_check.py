#!/usr/bin/env python3
import argparse
import json
import os
import re
import subprocess
import sys


def fail(message):
    print(f"BLY_SYNC FAIL: {message}")
    sys.exit(1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--yosys", default="yosys")
    parser.add_argument("--top", default="bly_venc_top")
    parser.add_argument("--sync", default="bly_reset_sync")
    parser.add_argument("--inputs", default="rst_n,preset_n",
                        help="asynchronous inputs of the top, each of which must reach a synchronizer")
    parser.add_argument("--out", required=True)
    parser.add_argument("sources", nargs="+")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    netlist = os.path.join(args.out, "netlist.json")
    log = os.path.join(args.out, "yosys.log")
    if os.path.exists(netlist):
        os.remove(netlist)

    # ELABORATION
    # Every module but the top and the synchronizer is kept as a black box, and a connection to a
    # black box counts as a reader.
    boxes = []
    for source in args.sources:
        with open(source) as handle:
            boxes += re.findall(r"^\s*module\s+(\w+)", handle.read(), re.MULTILINE)
    boxes = [name for name in boxes if name not in (args.top, args.sync)]
    box_args = " ".join(f"--blackboxed-module {name}" for name in boxes)
    script = (f"read_slang --top {args.top} {box_args} {' '.join(args.sources)}; "
              f"hierarchy -top {args.top}; proc; flatten; opt_clean; "
              f"write_json {netlist}")
    with open(log, "w") as handle:
        result = subprocess.run([args.yosys, "-p", script], stdout=handle,
                                stderr=subprocess.STDOUT, env=dict(os.environ, TMPDIR="/tmp"))
    if result.returncode != 0 or not os.path.exists(netlist):
        fail(f"yosys failed (log {log})")

    with open(netlist) as handle:
        design = json.load(handle)
    module = design["modules"].get(args.top)
    if module is None:
        fail(f"no module {args.top} in the netlist")

    # READERS OF EVERY BIT
    flops = {}
    readers = {}
    for name, cell in module["cells"].items():
        directions = cell.get("port_directions", {})
        for port, bits in cell["connections"].items():
            if directions.get(port, "input") == "output":
                continue
            for bit in bits:
                if isinstance(bit, int):
                    readers.setdefault(bit, []).append((name, port))
        if cell["type"] in ("$dff", "$sdff", "$adff", "$dffe", "$sdffe", "$adffe", "$aldff"):
            flops[name] = cell
    output_bits = {}
    for port, info in module["ports"].items():
        if info["direction"] != "input":
            for bit in info["bits"]:
                output_bits.setdefault(bit, []).append(port)

    # FIRST STAGES
    # An asynchronous input port may feed only the data input of plain flops, the first stages.
    # The output of a first stage must feed exactly one reader, the data input of a plain flop.
    errors = []
    checked = 0
    for port in args.inputs.split(","):
        info = module["ports"].get(port)
        if info is None or info["direction"] != "input":
            fail(f"{args.top} has no input {port}")
        for bit in info["bits"]:
            for load, load_port in readers.get(bit, []):
                load_cell = module["cells"][load]
                if load_cell["type"] != "$dff" or load_port != "D":
                    errors.append(f"{port} is read by {load} ({load_cell['type']}.{load_port}), "
                                  f"not by a synchronizer flop")
            first_stages = [name for name, cell in flops.items()
                            if bit in cell["connections"]["D"]]
            if not first_stages:
                errors.append(f"{port} reaches no flop directly")
                continue
            for name in first_stages:
                cell = flops[name]
                index = cell["connections"]["D"].index(bit)
                q_bit = cell["connections"]["Q"][index]
                label = f"{name} (from {port})"
                checked += 1
                if cell["type"] != "$dff":
                    errors.append(f"{label} is a {cell['type']}, not a plain flop")
                if q_bit in output_bits:
                    errors.append(f"{label} drives output {', '.join(output_bits[q_bit])}")
                loads = readers.get(q_bit, [])
                for load, load_port in loads:
                    load_cell = module["cells"][load]
                    if load_cell["type"] != "$dff" or load_port != "D":
                        errors.append(f"{label} is read by {load} ({load_cell['type']}.{load_port})")
                if len(loads) != 1:
                    errors.append(f"{label} has {len(loads)} readers, not one")
                else:
                    print(f"BLY_SYNC stage {label} -> {loads[0][0]}")

    if errors:
        for error in errors:
            print(f"BLY_SYNC error: {error}")
        fail(f"{len(errors)} errors")
    print(f"BLY_SYNC PASS: {checked} first stages drive only their second stage")


if __name__ == "__main__":
    main()
