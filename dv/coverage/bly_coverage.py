#!/usr/bin/env python3
import argparse
import fnmatch
import re
import sys
from collections import defaultdict

TARGET = 90.0
LINE_ARMS = {"if", "else", "elsif", "case"}


def read_points(path):
    points = defaultdict(int)
    with open(path) as data:
        for text in data:
            if text.startswith("#") or not text.strip():
                continue
            match = re.fullmatch(r"C '(.*)' (\d+)\s*", text)
            if not match:
                sys.exit(f"{path}: unparsed line: {text.rstrip()}")
            fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01")[1:])
            # Instances of one module share a source point, so their counts are summed.
            key = tuple(fields.get(name, "") for name in ("f", "l", "n", "t", "o", "S", "h"))
            if fields.get("t") in ("line", "branch"):
                key = key[:6]
            points[key] += int(match.group(2))
    return points


def span_lines(span):
    for part in span.split(","):
        first, _, last = part.partition("-")
        yield from range(int(first), int(last or first) + 1)


def read_exclusions(path):
    rules = []
    with open(path) as table:
        for text in table:
            if text.startswith("#") or not text.strip():
                continue
            fields = text.split(None, 2)
            if len(fields) < 3 or not re.fullmatch(r"all|\d+-\d+", fields[1]):
                sys.exit(f"{path}: an exclusion needs a file, a line range and a reason: {text.rstrip()}")
            first, last = (1, 10**9) if fields[1] == "all" else map(int, fields[1].split("-"))
            rules.append([fields[0], first, last, 0])
    return rules


def excluded(rules, path, line):
    for rule in rules:
        if fnmatch.fnmatch(path, rule[0]) and rule[1] <= line <= rule[2]:
            rule[3] += 1
            return True
    return False


def unit_of(path):
    match = re.search(r"(?:^|/)rtl/(.+)$", path)
    if not match:
        return None
    parts = match.group(1).split("/")
    return parts[0] if len(parts) > 1 else "top"


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("merged")
    parser.add_argument("exclusions")
    parser.add_argument("cover_points")
    parser.add_argument("logs", nargs="*")
    args = parser.parse_args()

    points = read_points(args.merged)
    rules = read_exclusions(args.exclusions)

    # LINES AND BRANCHES
    line_counts = defaultdict(list)
    branches = defaultdict(lambda: [0, 0])
    user_points = {}
    for (path, line, _, kind, comment, span, *hierarchy), count in points.items():
        unit = unit_of(path)
        if kind in ("user", "covergroup"):
            user_points[f"{hierarchy[0]} {comment}".strip()] = count
            continue
        if unit is None or excluded(rules, path, int(line)):
            continue
        if span:
            for number in span_lines(span):
                line_counts[(unit, path, number)].append(count)
        if kind == "branch" or comment in LINE_ARMS:
            branches[unit][0] += count > 0
            branches[unit][1] += 1

    lines = defaultdict(lambda: [0, 0])
    for (unit, _, _), counts in line_counts.items():
        lines[unit][0] += min(counts) > 0
        lines[unit][1] += 1

    print(f"{'unit':<8} {'lines':>13} {'%':>6}  {'branches':>13} {'%':>6}")
    row = "{:<8} {:>6}/{:<6} {:6.1f}  {:>6}/{:<6} {:6.1f}"
    for unit in sorted(set(lines) | set(branches)):
        line_hit, line_total = lines[unit]
        branch_hit, branch_total = branches[unit]
        print(row.format(unit, line_hit, line_total, percent(line_hit, line_total),
                         branch_hit, branch_total, percent(branch_hit, branch_total)))
    line_hit, line_total = (sum(pair[index] for pair in lines.values()) for index in (0, 1))
    branch_hit, branch_total = (sum(pair[index] for pair in branches.values()) for index in (0, 1))
    line_percent = percent(line_hit, line_total)
    branch_percent = percent(branch_hit, branch_total)
    print(row.format("total", line_hit, line_total, line_percent, branch_hit, branch_total, branch_percent))

    failed = line_total == 0 or line_percent < TARGET or branch_percent < TARGET
    for rule in rules:
        if rule[3] == 0:
            print(f"exclusion {rule[0]} {rule[1]}-{rule[2]} matches no coverage point")
            failed = True

    # COVER POINTS
    print("\ncover points of the test plan")
    log_lines = []
    for log in args.logs:
        with open(log, errors="replace") as text:
            log_lines += text.read().splitlines()
    sizes = [re.search(r" (\d+)x(\d+) depth .* taken", line) for line in log_lines]
    found = {
        "log": log_lines,
        "user": [key for key, count in user_points.items() if count],
        "size": [f"width {int(size[1]) % 16} height {int(size[2]) % 16}" for size in sizes if size],
    }
    missed = 0
    listed = 0
    with open(args.cover_points) as table:
        for text in table:
            if text.startswith("#") or not text.strip():
                continue
            evidence, _, name = (field.strip() for field in text.rpartition(" | "))
            if not name or not evidence:
                sys.exit(f"{args.cover_points}: unparsed line: {text.rstrip()}")
            hit = evidence != "none"
            for term in evidence.split(" & ") if hit else []:
                source, _, pattern = term.partition(":")
                if source not in found:
                    sys.exit(f"{args.cover_points}: unknown evidence {term}")
                hit &= any(re.search(pattern.strip(), item) for item in found[source])
            missed += not hit
            listed += 1
            print(f"  {'hit   ' if hit else 'MISSED'} {name}{'' if evidence != 'none' else ' (no evidence defined)'}")

    print("\ncover properties and covergroup bins")
    for key, count in sorted(user_points.items()):
        print(f"  {'hit   ' if count else 'MISSED'} {key} ({count})")

    failed |= missed > 0 or listed == 0
    print(f"\ncoverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, "
          f"{listed - missed} of {listed} cover points hit, target {'missed' if failed else 'met'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
