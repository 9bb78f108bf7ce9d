#!/usr/bin/env python3
import argparse
import os
import re
import subprocess
import sys
import tempfile

errors = []


def fail(message):
    errors.append(message)


# SPECIFICATION TABLES
def section(text, title):
    lines = text.splitlines()
    for index, line in enumerate(lines):
        if line.strip() == title and index + 1 < len(lines) and re.fullmatch(r"[-=~^]+", lines[index + 1].strip()):
            underline = lines[index + 1].strip()[0]
            body = []
            for later in range(index + 2, len(lines)):
                if later + 1 < len(lines) and lines[later].strip() and \
                        re.fullmatch(re.escape(underline) + "+", lines[later + 1].strip()) and \
                        len(lines[later + 1].strip()) >= len(lines[later].strip()):
                    break
                body.append(lines[later])
            return "\n".join(body)
    fail(f"specification has no section '{title}'")
    return ""


def list_tables(text):
    """Every list-table of the text as a list of rows, each a list of cell strings."""
    tables = []
    rows = None
    cell_indent = None
    for line in text.splitlines():
        if line.strip().startswith(".. list-table::"):
            rows = []
            tables.append(rows)
            continue
        if rows is None:
            continue
        row_match = re.match(r"^(\s*)\* - (.*)$", line)
        cell_match = re.match(r"^(\s*)  - (.*)$", line)
        if row_match:
            rows.append([row_match.group(2).strip()])
            cell_indent = len(row_match.group(1)) + 4
        elif cell_match and rows and len(cell_match.group(1)) + 2 == cell_indent - 2:
            rows[-1].append(cell_match.group(2).strip())
        elif rows and line.strip() and cell_indent is not None and \
                len(line) - len(line.lstrip()) >= cell_indent:
            rows[-1][-1] += " " + line.strip()
        elif line.strip() and not line.strip().startswith(":") and \
                (len(line) - len(line.lstrip())) < 3:
            rows = None
            cell_indent = None
    return tables


def number(text):
    text = text.replace("_", "").replace(",", "").strip()
    return int(text, 0)


def fields_of(contents):
    """Named fields of a register's contents cell: name -> (high bit, low bit)."""
    fields = {}
    for match in re.finditer(r"\bbits? (\d+)(?::(\d+))? ``(\w+)``", contents):
        high = int(match.group(1))
        low = int(match.group(2)) if match.group(2) else high
        fields[match.group(3)] = (high, low)
    return fields


# HEADER
def c_value(expression, name, known=None):
    cleaned = re.sub(r"/\*.*?\*/", "", expression).strip()
    for other, value in (known or {}).items():
        if value is not None:
            cleaned = re.sub(r"\b%s\b" % other, str(value), cleaned)
    cleaned = re.sub(r"\(uint32_t\)", "", cleaned)
    cleaned = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", cleaned)
    if not re.fullmatch(r"[0-9A-Fa-fx()<>|&+\-* \t]+", cleaned):
        fail(f"header: cannot evaluate {name} = {expression}")
        return None
    try:
        return int(eval(cleaned, {"__builtins__": {}}))
    except Exception:
        fail(f"header: cannot evaluate {name} = {expression}")
        return None


def parse_header(text):
    defines = {}
    functions = {}
    events = {}
    enum = re.search(r"enum\s+bly_event\s*\{([^}]*)\}", text)
    if not enum:
        fail("header: no enum bly_event")
    else:
        for item in enum.group(1).split(","):
            item = item.strip()
            if not item:
                continue
            match = re.fullmatch(r"(\w+)\s*=\s*(\d+)", item)
            if not match:
                fail(f"header: cannot parse event '{item}'")
                continue
            events[match.group(1)] = int(match.group(2))
    joined = re.sub(r"\\\n", " ", text)
    for line in joined.splitlines():
        stripped = line.strip()
        if not stripped.startswith("#define"):
            continue
        match = re.match(r"#define\s+(\w+)\(([^)]*)\)\s+(.*)$", stripped)
        if match:
            functions[match.group(1)] = ([p.strip() for p in match.group(2).split(",")], match.group(3))
            continue
        match = re.match(r"#define\s+(\w+)\s*(.*)$", stripped)
        if not match:
            fail(f"header: cannot parse '{stripped}'")
            continue
        if match.group(2) == "":
            defines[match.group(1)] = None
        else:
            expression = match.group(2)
            for event, value in events.items():
                expression = re.sub(r"\b%s\b" % event, str(value), expression)
            defines[match.group(1)] = c_value(expression, match.group(1), defines)
    return defines, functions, events


def header_lines(text):
    """Every line of the header outside comments must be a guard, an include, a definition, the
    event enum or an inline function, or the check fails. Returns the inline function names."""
    inline = []
    code = re.sub(r"/\*.*?\*/", lambda m: "\n" * m.group(0).count("\n"), text, flags=re.S)
    code = re.sub(r"//[^\n]*", "", code)
    depth = 0
    block = None
    continued = False
    for number_, line in enumerate(code.splitlines(), 1):
        stripped = line.strip()
        if continued:
            continued = stripped.endswith("\\")
            continue
        if depth > 0:
            depth += line.count("{") - line.count("}")
            if depth == 0 and block == "enum" and not re.fullmatch(r"\}\s*;", stripped):
                fail(f"header line {number_}: cannot parse the end of the enum '{stripped}'")
            continue
        if not stripped:
            continue
        if re.fullmatch(r"#(ifndef|define|endif)\b.*", stripped) or \
                re.fullmatch(r"#include\s+<\w+\.h>", stripped):
            continued = stripped.endswith("\\")
            continue
        match = re.match(r"static inline uint32_t (\w+)\(([^)]*)\)\s*\{", stripped)
        if match:
            inline.append(match.group(1))
            block = "function"
            depth = line.count("{") - line.count("}")
            continue
        if re.fullmatch(r"enum\s+bly_event\s*\{", stripped):
            block = "enum"
            depth = 1
            continue
        fail(f"header line {number_}: cannot parse '{stripped}'")
    if depth != 0:
        fail("header: unbalanced braces")
    return inline


def call(functions, name, arguments):
    if name not in functions:
        fail(f"header: no macro {name}")
        return None
    parameters, body = functions[name]
    for parameter, argument in zip(parameters, arguments):
        body = re.sub(r"\b%s\b" % re.escape(parameter), str(argument), body)
    return c_value(body, name)


# Header stems of register names where the header shortens the specification's field name.
FIELD_STEMS = {
    ("CFG_FORMAT", "BIT_DEPTH"): "BLY_CFG_FORMAT_DEPTH",
    ("CFG_OFFSET", "SLOT_OFFSET"): "BLY_CFG_OFFSET",
}


def field_mask(high, low):
    return ((1 << (high - low + 1)) - 1) << low


# Access column of the register table and the header's access constant for it.
ACCESS_TYPES = {
    "RO": "BLY_ACCESS_RO",
    "RW": "BLY_ACCESS_RW",
    "W1C": "BLY_ACCESS_W1C",
    "RC by write": "BLY_ACCESS_RC",
    "WO": "BLY_ACCESS_WO",
}

# Registers whose contents cell names no field with a bit range, because their bits are given
# by another table or by the register as a whole.
WHOLE_REGISTERS = ("ID", "STATUS", "FRAME_NUMBER", "IRQ_STATUS", "IRQ_ENABLE", "CNT_PAYLOAD_BYTES",
                   "CNT_BUDGET_BYTES")

# The header's inline functions that the slot arithmetic below compiles.
SLOT_FUNCTIONS = ("bly_ctu_columns", "bly_row_period", "bly_slot_beats", "bly_offset_min",
                  "bly_offset_max")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--spec", required=True)
    parser.add_argument("--header", required=True)
    parser.add_argument("--cc", default="gcc")
    arguments = parser.parse_args()

    with open(arguments.spec) as handle:
        spec = handle.read()
    with open(arguments.header) as handle:
        header = handle.read()
    defines, functions, events = parse_header(header)
    inline = header_lines(header)
    used = set()
    for name in inline:
        if name not in SLOT_FUNCTIONS:
            fail(f"header function {name} matches nothing in the specification")
    access_values = {}
    for access, define in ACCESS_TYPES.items():
        if define not in defines or defines[define] is None:
            fail(f"header lacks {define} (access type {access})")
        else:
            access_values[access] = defines[define]
            used.add(define)
    if len(set(access_values.values())) != len(access_values):
        fail("header access types are not distinct")

    def expect_access(register, access):
        if access not in ACCESS_TYPES:
            fail(f"cannot parse the access type of {register}: {access}")
        elif access in access_values:
            expect(f"BLY_{register}_ACCESS", access_values[access], f"{register} access")

    def expect(name, value, what):
        if name not in defines:
            fail(f"header lacks {name} ({what})")
            return
        used.add(name)
        if defines[name] != value:
            shown = "?" if defines[name] is None else hex(defines[name])
            fail(f"{name} is {shown}, the specification gives {hex(value)} ({what})")

    # register map
    registers = section(spec, "Registers")
    tables = list_tables(registers)
    if len(tables) < 2:
        fail("cannot find the register and STATUS tables")
        tables += [[], []]
    register_rows = [row for row in tables[0][1:]]
    if not register_rows:
        fail("register table is empty")
    reset_values = {}
    for row in register_rows:
        if len(row) != 5:
            fail(f"cannot parse register row {row}")
            continue
        address, name, access, reset, contents = row
        name = name.strip("`").strip()
        range_match = re.fullmatch(r"(0x[0-9A-Fa-f]+) to (0x[0-9A-Fa-f]+)", address)
        if range_match:
            first = int(range_match.group(1), 16)
            last = int(range_match.group(2), 16)
            if name == "CNT_*":
                if first != 0x40 or call(functions, "BLY_CNT", [0]) != first:
                    fail(f"BLY_CNT(0) does not give {hex(first)}")
                used.add("BLY_CNT")
                counter_range = (first, last)
                expect_access("CNT", access)
                if reset != "0":
                    fail(f"cannot parse the reset value of {name}: {reset}")
            elif name == "MIP_TABLE":
                expect("BLY_MIP_TABLE", first, "MIP table window")
                expect_access("MIP_TABLE", access)
                if reset != "kept":
                    fail(f"cannot parse the reset value of {name}: {reset}")
                words = re.search(r"([\d,]+) words", contents)
                if not words:
                    fail("cannot parse the MIP table size")
                else:
                    expect("BLY_MIP_TABLE_WORDS", number(words.group(1)), "MIP table words")
                    if first + 4 * number(words.group(1)) - 1 != last:
                        fail("MIP table window range does not match its word count")
            else:
                fail(f"cannot parse register range {row}")
            continue
        if not re.fullmatch(r"0x[0-9A-Fa-f]+", address):
            fail(f"cannot parse register address {row}")
            continue
        expect(f"BLY_{name}", int(address, 16), f"{name} offset")
        expect_access(name, access)
        if reset == "0":
            reset_values[name] = 0
            if f"BLY_{name}_RESET" in defines:
                expect(f"BLY_{name}_RESET", 0, f"{name} reset value")
        elif reset == "kept":
            fail(f"register {name} has no reset value")
        else:
            try:
                value = number(reset)
            except ValueError:
                fail(f"cannot parse the reset value of {name}: {reset}")
                continue
            reset_values[name] = value
            reset_name = "BLY_ID_VALUE" if name == "ID" else f"BLY_{name}_RESET"
            expect(reset_name, value, f"{name} reset value")

        fields = fields_of(contents)
        named = len(re.findall(r"\bbits? \d+(?::\d+)? ``\w+``", contents))
        mentioned = len(re.findall(r"\bbits? \d+(?::\d+)?\b", contents))
        if named != len(fields):
            fail(f"{name} names a field twice: {contents}")
        if mentioned != named and name != "LAST_SLICE":
            fail(f"cannot parse every bit range of {name}: {contents}")
        occupied = 0
        for field, (high, low) in fields.items():
            if high > 31 or high < low:
                fail(f"{name}.{field} has bits {high}:{low}, outside a 32-bit register")
                continue
            if occupied & field_mask(high, low):
                fail(f"{name}.{field} overlaps another field")
            occupied |= field_mask(high, low)
        if fields and reset_values.get(name, 0) & ~occupied:
            fail(f"{name} reset value {hex(reset_values[name])} sets bits outside its fields")
        for field, (high, low) in fields.items():
            stem = FIELD_STEMS.get((name, field), f"BLY_{name}_{field}")
            if high == low and f"{stem}_SHIFT" not in defines:
                expect(stem, 1 << low, f"{name}.{field}")
            else:
                if f"{stem}_SHIFT" in defines:
                    expect(f"{stem}_SHIFT", low, f"{name}.{field} position")
                elif low != 0:
                    fail(f"header lacks {stem}_SHIFT ({name}.{field})")
                expect(f"{stem}_MASK", field_mask(high, low), f"{name}.{field} mask")
            default = re.search(r"``%s``[^`(]*\(([\d,]+)[\),]" % re.escape(field), contents)
            if default and name in reset_values:
                if (reset_values[name] >> low) & ((1 << (high - low + 1)) - 1) != number(default.group(1)):
                    fail(f"{name}.{field} default {default.group(1)} disagrees with the reset value")
        if name in WHOLE_REGISTERS and fields:
            fail(f"{name} has fields that the check does not compare: {contents}")
        if name == "LAST_SLICE":
            match = re.fullmatch(r"bits 15:0 payload length and bits 23:16 row .*", contents)
            if not match:
                fail(f"cannot parse LAST_SLICE contents: {contents}")
            expect("BLY_LAST_SLICE_BYTES_MASK", field_mask(15, 0), "LAST_SLICE length")
            expect("BLY_LAST_SLICE_ROW_SHIFT", 16, "LAST_SLICE row position")
            expect("BLY_LAST_SLICE_ROW_MASK", field_mask(23, 16), "LAST_SLICE row mask")
        elif name in WHOLE_REGISTERS:
            pass
        elif not fields:
            fail(f"cannot parse the fields of {name}: {contents}")

    # value macros against the reset values
    if "CFG_SIZE" in reset_values:
        value = call(functions, "BLY_CFG_SIZE_VALUE", [reset_values["CFG_SIZE"] & 0xFFF,
                                                        (reset_values["CFG_SIZE"] >> 16) & 0xFFF])
        if value != reset_values["CFG_SIZE"]:
            fail("BLY_CFG_SIZE_VALUE does not rebuild the CFG_SIZE reset value")
        used.add("BLY_CFG_SIZE_VALUE")
    if "CFG_RATE" in reset_values:
        value = call(functions, "BLY_CFG_RATE_VALUE", [reset_values["CFG_RATE"] & 0x3F,
                                                        (reset_values["CFG_RATE"] >> 8) & 0x7F])
        if value != reset_values["CFG_RATE"]:
            fail("BLY_CFG_RATE_VALUE does not rebuild the CFG_RATE reset value")
        used.add("BLY_CFG_RATE_VALUE")
    for depth, code in ((8, 0), (10, 1), (12, 2)):
        expect(f"BLY_DEPTH_{depth}", code, "bit depth code")

    # STATUS bits
    status_rows = tables[1][1:] if len(tables) > 1 else []
    if not status_rows:
        fail("STATUS table is empty")
    for row in status_rows:
        if len(row) != 3 or not row[0].isdigit():
            fail(f"cannot parse STATUS row {row}")
            continue
        expect(f"BLY_STATUS_{row[1].strip('`')}", 1 << int(row[0]), "STATUS bit")

    # events and counters
    event_tables = list_tables(section(spec, "Events, counters and interrupt"))
    event_rows = event_tables[0][1:] if event_tables else []
    if not event_rows:
        fail("event table is empty")
    for row in event_rows:
        if len(row) != 3 or not row[0].isdigit() or not re.fullmatch(r"``CNT_\w+``", row[1]):
            fail(f"cannot parse event row {row}")
            continue
        bit = int(row[0])
        stem = row[1].strip("`")[len("CNT_"):]
        name = f"BLY_EV_{stem}"
        if name not in events:
            fail(f"header lacks event {name}")
        elif events[name] != bit:
            fail(f"{name} is {events[name]}, the specification gives {bit}")
        address = call(functions, "BLY_CNT", [bit])
        if address != 0x40 + 4 * bit:
            fail(f"BLY_CNT({bit}) is {address}, expected {hex(0x40 + 4 * bit)}")
    spec_events = {f"BLY_EV_{r[1].strip('`')[4:]}" for r in event_rows if len(r) == 3}
    for name in events:
        if name != "BLY_EV_COUNT" and name not in spec_events:
            fail(f"header event {name} is not in the specification")
    if events.get("BLY_EV_COUNT") != len(event_rows):
        fail(f"BLY_EV_COUNT is {events.get('BLY_EV_COUNT')}, the specification has {len(event_rows)} events")
    if "counter_range" in locals():
        if counter_range[1] != 0x40 + 4 * (len(event_rows) - 1):
            fail("CNT_* range does not end at the last event counter")
    if call(functions, "BLY_IRQ_BIT", [3]) != 8:
        fail("BLY_IRQ_BIT(3) is not bit 3")
    used.add("BLY_IRQ_BIT")
    expect("BLY_IRQ_ALL", (1 << len(event_rows)) - 1, "every event bit")

    # timing constants
    timing_tables = list_tables(section(spec, "Timing"))
    timing = {}
    for row in timing_tables[0][1:] if timing_tables else []:
        if len(row) == 3:
            timing[row[0].strip("`")] = row[1]
    for name, define in (("R_MIN", "BLY_R_MIN"), ("T_FLUSH", "BLY_T_FLUSH")):
        match = re.fullmatch(r"(\d+) (slots|cycles)", timing.get(name, ""))
        if not match:
            fail(f"cannot parse the timing constant {name}")
        else:
            expect(define, int(match.group(1)), name)
    match = re.search(r"Every CTU takes (\d+) cycles", spec)
    if not match:
        fail("cannot find the cycles per CTU")
    else:
        expect("BLY_SLOT_CYCLES", int(match.group(1)), "cycles per CTU")
    match = re.search(r"the header \((\d+) beats\)", spec)
    if not match:
        fail("cannot find the header length in beats")
    else:
        expect("BLY_HEADER_BEATS", int(match.group(1)), "header beats")

    # every header definition belongs to something above
    for name in list(defines) + list(functions):
        if name not in used and name != "BLY_VENC_REGS_H":
            fail(f"header definition {name} matches nothing in the specification")

    # slot arithmetic of the header against the worked example of the specification
    example = re.search(r"At 3840 x 2160 and 30 frames per second with (\d+) bits per pixel, ``P`` is "
                        r"([\d,]+) cycles,\s+``OFFSET_MIN`` is ([\d,]+), ``SLOT_BEATS`` is ([\d,]+) and "
                        r"``OFFSET_MAX`` is ([\d,]+)\.", re.sub(r"\s+", " ", spec))
    offset_reset = re.search(r"``SLOT_OFFSET`` in cycles \(([\d,]+), the smallest offset at the reset width\)",
                             spec)
    if not example or not offset_reset or "CFG_SIZE" not in reset_values or "CFG_RATE" not in reset_values:
        fail("cannot find the worked slot example or the reset offset")
    else:
        bpp16 = 16 * int(example.group(1))
        reset_width = reset_values["CFG_SIZE"] & 0xFFF
        reset_bpp16 = reset_values["CFG_RATE"] & 0x3F
        program = f"""
#include <stdio.h>
#include "{os.path.abspath(arguments.header)}"
int main(void) {{
  printf("%u %u %u %u %u %u %u %u\\n", bly_row_period(3840), bly_offset_min(3840),
         bly_slot_beats(3840, {bpp16}), bly_offset_max(3840, {bpp16}), bly_offset_min({reset_width}),
         bly_ctu_columns(64), bly_ctu_columns(65), bly_ctu_columns(3840));
  return bly_offset_max({reset_width}, {reset_bpp16}) < bly_offset_min({reset_width});
}}
"""
        with tempfile.TemporaryDirectory() as folder:
            source = os.path.join(folder, "slot.c")
            binary = os.path.join(folder, "slot")
            with open(source, "w") as handle:
                handle.write(program)
            built = subprocess.run([arguments.cc, "-std=c99", "-Wall", "-Werror", "-o", binary, source],
                                   capture_output=True, text=True)
            if built.returncode != 0:
                fail(f"the header does not compile: {built.stderr.strip()}")
            else:
                ran = subprocess.run([binary], capture_output=True, text=True)
                got = [int(v) for v in ran.stdout.split()] if ran.stdout.strip() else []
                want = [number(example.group(i)) for i in range(2, 6)] + [number(offset_reset.group(1))]
                want += [-(-width // 16) for width in (64, 65, 3840)]
                if got != want:
                    fail(f"slot arithmetic of the header gives {got}, the specification {want}")
                if ran.returncode != 0:
                    fail("the reset configuration has no legal offset by the header's arithmetic")

    for message in errors:
        print(f"MISMATCH {message}")
    if errors:
        print(f"register header check: {len(errors)} mismatches")
        return 1
    print(f"register header check: {len(register_rows)} registers, {len(status_rows)} STATUS bits, "
          f"{len(event_rows)} events agree")
    return 0


if __name__ == "__main__":
    sys.exit(main())
