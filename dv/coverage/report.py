#!/usr/bin/env python3
# RTL coverage report

import argparse
import glob
import os
import re
import sys
from collections import defaultdict

UNITS = ("mac", "thr", "ing", "bat", "rtx", "sch", "tx", "rxp", "trx", "vrx", "con", "csr", "timebase", "toe")


class Failure(Exception):
    pass


def progress(text):
    print(f"report: {text}", flush=True)


def unit_of(path):
    stem = os.path.splitext(os.path.basename(path))[0]
    parts = stem.split("_")
    if len(parts) > 1 and parts[0] == "bk" and parts[1] in UNITS:
        return parts[1]
    return "shared"


def read_lines(path):
    if not os.path.isfile(path):
        raise Failure(f"{path} is missing")
    with open(path, encoding="utf-8", errors="replace") as handle:
        return handle.read().splitlines()


# Parse the lcov file that verilator_coverage wrote
def read_info(path):
    lines_by_file = defaultdict(dict)
    current = None
    for number, text in enumerate(read_lines(path), 1):
        text = text.strip()
        if not text or text.startswith("TN:"):
            continue
        key, _, value = text.partition(":")
        if text == "end_of_record":
            current = None
        elif key == "SF":
            current = os.path.realpath(value)
        elif current is None:
            raise Failure(f"{path}:{number}: record outside a source file: {text}")
        elif key == "DA":
            fields = value.split(",")
            if len(fields) < 2 or not fields[0].isdigit() or not fields[1].isdigit():
                raise Failure(f"{path}:{number}: cannot parse {text}")
            line = int(fields[0])
            lines_by_file[current][line] = max(lines_by_file[current].get(line, 0), int(fields[1]))
        elif key in ("BRDA", "BRF", "BRH", "LF", "LH", "FN", "FNDA", "FNF", "FNH"):
            continue
        else:
            raise Failure(f"{path}:{number}: cannot parse {text}")
    if not lines_by_file:
        raise Failure(f"{path} holds no source file")
    return lines_by_file


# Parse the merged coverage data, summing each point over its instances
def read_data(path):
    lines = read_lines(path)
    if not lines or not lines[0].startswith("# SystemC::Coverage"):
        raise Failure(f"{path} is not a coverage data file")
    points = defaultdict(int)
    spans = {}
    pattern = re.compile(r"^C '(.*)' (\d+)$")
    for number, text in enumerate(lines[1:], 2):
        match = pattern.match(text)
        if not match:
            raise Failure(f"{path}:{number}: cannot parse the line")
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if item)
        if not all(name in fields for name in ("f", "l", "t")):
            raise Failure(f"{path}:{number}: point without file, line or type")
        key = (fields["t"], os.path.realpath(fields["f"]), int(fields["l"]), fields.get("n", ""), fields.get("o", ""))
        points[key] += int(match.group(2))
        spans[key] = fields.get("S", fields["l"])
    return points, spans


# Read one exclusion a line: file, line range and reason
def read_exclusions(path, root):
    exclusions = []
    for number, text in enumerate(read_lines(path), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r"^(\S+)\s+(\d+)(?:-(\d+))?\s+(\S.*)$", text)
        if not match:
            raise Failure(f"{path}:{number}: expected a file, a line range and a reason")
        source = os.path.realpath(os.path.join(root, match.group(1)))
        first = int(match.group(2))
        last = int(match.group(3) or first)
        length = len(read_lines(source))
        if not 1 <= first <= last <= length:
            raise Failure(f"{path}:{number}: lines {first}-{last} are outside {match.group(1)}")
        exclusions.append({"file": source, "name": match.group(1), "first": first, "last": last,
                           "reason": match.group(4), "lines": 0, "branches": 0})
    return exclusions


def excluded(exclusions, source, line):
    for exclusion in exclusions:
        if exclusion["file"] == source and exclusion["first"] <= line <= exclusion["last"]:
            return exclusion
    return None


# Find the cover property statements of the checkers
def read_covers(sva_files):
    covers = []
    for path in sva_files:
        text = "\n".join(read_lines(path))
        text = re.sub(r"/\*.*?\*/", lambda match: re.sub(r"[^\n]", " ", match.group(0)), text, flags=re.S)
        text = re.sub(r"//[^\n]*", "", text)
        for match in re.finditer(r"(?:\b(\w+)\s*:\s*)?\bcover\s+property\b", text):
            end = text.find(";", match.end())
            if end < 0:
                raise Failure(f"{path}: cover property without an end")
            first = text.count("\n", 0, match.start()) + 1
            last = text.count("\n", 0, end) + 1
            covers.append({"file": os.path.realpath(path), "first": first, "last": last,
                           "name": match.group(1) or f"line {first}", "count": None})
    return covers


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit:6d}/{total:<6d} {percent(hit, total):6.1f}%"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--root", required=True)
    parser.add_argument("--info", required=True)
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--filelist", required=True)
    parser.add_argument("--minimum", type=float, default=90.0)
    arguments = parser.parse_args()

    root = os.path.realpath(arguments.root)
    rtl = os.path.join(root, "rtl") + os.sep
    sva = os.path.join(root, "dv", "sva")

    # Load the inputs
    progress(f"reading {arguments.info}")
    lines_by_file = read_info(arguments.info)
    progress(f"reading {arguments.data}")
    points, spans = read_data(arguments.data)
    progress(f"reading {arguments.exclusions}")
    exclusions = read_exclusions(os.path.join(root, arguments.exclusions), root)
    progress(f"{len(exclusions)} exclusions")

    # Check that every shipped file was measured
    shipped = []
    for text in read_lines(os.path.join(root, arguments.filelist)):
        text = text.strip()
        if text and not text.startswith(("#", "//", "+", "-")):
            shipped.append(os.path.realpath(os.path.join(root, text)))
    missing = [path for path in shipped if not os.path.isfile(path)]
    if missing:
        raise Failure("files of the file list are missing: " + " ".join(missing))
    measured = {path for path in lines_by_file if path.startswith(rtl)}
    unmeasured = [path for path in shipped if path not in measured]
    for path in unmeasured:
        source = "\n".join(read_lines(path))
        if re.search(r"\balways\b|\binitial\b", source):
            raise Failure(f"{os.path.relpath(path, root)} has procedural code but no coverage data")
        progress(f"{os.path.relpath(path, root)} has no procedural code, so it holds no coverage point")

    # Count lines and branches per file
    totals = defaultdict(lambda: [0, 0, 0, 0])
    missed_lines = defaultdict(list)
    missed_branches = defaultdict(list)
    for source in sorted(measured):
        for line, count in lines_by_file[source].items():
            exclusion = excluded(exclusions, source, line)
            if exclusion:
                exclusion["lines"] += 1
                continue
            totals[source][1] += 1
            totals[source][0] += count > 0
            if not count:
                missed_lines[source].append(line)
    for (kind, source, line, _, comment), count in points.items():
        if kind != "branch" or not source.startswith(rtl):
            continue
        exclusion = excluded(exclusions, source, line)
        if exclusion:
            exclusion["branches"] += 1
            continue
        totals[source][3] += 1
        totals[source][2] += count > 0
        if not count:
            missed_branches[source].append(f"{line} {comment}")

    for exclusion in exclusions:
        if not exclusion["lines"] and not exclusion["branches"]:
            raise Failure(f"exclusion of {exclusion['name']} {exclusion['first']}-{exclusion['last']} "
                          "matches no coverage point")

    # Print per file, per unit and in total
    print()
    print(f"{'file':<28} {'lines':>22} {'branches':>22}")
    units = defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    for source in sorted(totals):
        row = totals[source]
        print(f"{os.path.relpath(source, root):<28} {figure(row[0], row[1])} {figure(row[2], row[3])}")
        for index in range(4):
            units[unit_of(source)][index] += row[index]
            total[index] += row[index]
    print()
    print(f"{'unit':<28} {'lines':>22} {'branches':>22}")
    for unit in sorted(units):
        row = units[unit]
        print(f"{unit:<28} {figure(row[0], row[1])} {figure(row[2], row[3])}")
    print(f"{'total':<28} {figure(total[0], total[1])} {figure(total[2], total[3])}")

    # List what no test reached
    print()
    print("not reached:")
    for source in sorted(set(missed_lines) | set(missed_branches)):
        name = os.path.relpath(source, root)
        if missed_lines[source]:
            print(f"  {name} lines {' '.join(str(line) for line in sorted(missed_lines[source]))}")
        if missed_branches[source]:
            branches = sorted(missed_branches[source], key=lambda text: int(text.split()[0]))
            print(f"  {name} branches {', '.join(branches)}")

    # List the exclusions
    print()
    print(f"exclusions: {len(exclusions)}")
    for exclusion in exclusions:
        print(f"  {exclusion['name']} {exclusion['first']}-{exclusion['last']}: {exclusion['lines']} lines, "
              f"{exclusion['branches']} branches, {exclusion['reason']}")

    # Match the cover points of the data to the cover statements
    covers = read_covers(sorted(glob.glob(os.path.join(sva, "*.sv"))))
    for key, count in points.items():
        kind, source, line, _, comment = key
        if kind != "user" or not source.startswith(sva + os.sep):
            continue
        span = re.match(r"^(\d+)", spans[key])
        first = int(span.group(1)) if span else line
        owners = [cover for cover in covers if cover["file"] == source
                  and (cover["first"] <= line <= cover["last"] or cover["first"] <= first <= cover["last"])]
        if len(owners) != 1:
            raise Failure(f"user point {comment} at {os.path.relpath(source, root)}:{line} matches "
                          f"{len(owners)} cover statements")
        owners[0]["count"] = (owners[0]["count"] or 0) + count
    print()
    hit = sum(1 for cover in covers if cover["count"])
    print(f"cover points: {hit} of {len(covers)} hit")
    absent = []
    for cover in covers:
        where = f"{os.path.relpath(cover['file'], root)}:{cover['first']}"
        if cover["count"] is None:
            absent.append(where)
            state = "not in the data"
        else:
            state = f"{cover['count']} hits" if cover["count"] else "never hit"
        print(f"  {cover['name']:<24} {where:<32} {state}")
    if absent:
        raise Failure("cover statements compiled into no run: " + " ".join(absent))

    # Judge against the target
    print()
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    if not total[1] or not total[3]:
        raise Failure("no RTL line or branch was measured")
    verdict = line_percent >= arguments.minimum and branch_percent >= arguments.minimum
    print(f"coverage: lines {line_percent:.1f}%, branches {branch_percent:.1f}%, target {arguments.minimum:.0f}%, "
          f"{'met' if verdict else 'missed'}")
    return 0 if verdict else 1


if __name__ == "__main__":
    try:
        sys.exit(main())
    except Failure as failure:
        print(f"coverage: {failure}", flush=True)
        sys.exit(1)
