#!/usr/bin/env python3
# Coverage merge and check

import argparse
import collections
import filecmp
import glob
import os
import re
import subprocess
import sys

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", ".."))

# Verilator's point types counted as line and branch coverage, and its type of cover property points. Its line
# points are blocks of statements and the arms of if and case, so line coverage is counted over the source lines
# that they span.
LINE = "line"
BRANCH = "branch"
USER = "user"

# Folders whose cover properties are the test plan's cover points
COVER_FOLDERS = ("dv/chk/", "dv/cov/")

# Source file field of a point's key
SOURCE_FIELD = re.compile("\x01f\x02([^\x01']*)")

# Row of the exclusion list
EXCLUSION = re.compile(r'(\S+)\s+"((?:[^"\\]|\\.)+)"\s+(\S.*)')


def say(text):
    print("coverage: " + text, flush=True)


def fail(text):
    say("FAILED, " + text)
    sys.exit(1)


# Run a coverage tool from the repository folder
def run_tool(command):
    try:
        return subprocess.run(command, cwd=ROOT, capture_output=True, text=True)
    except OSError as error:
        fail(f"cannot run {command[0]}: {error}")


# Read one count file into a list of (fields, count)
def read_counts(path):
    points = []
    with open(path, encoding="utf-8", errors="replace") as handle:
        first = handle.readline()
        if not first.startswith("# SystemC::Coverage"):
            fail(f"{path} is not a coverage count file")
        for number, line in enumerate(handle, 2):
            line = line.rstrip("\n")
            if not line:
                continue
            if not line.startswith("C '") or "' " not in line:
                fail(f"{path} line {number} cannot be parsed")
            key, count = line[3:].rsplit("' ", 1)
            fields = {}
            for item in key.split("\x01")[1:]:
                name, _, value = item.partition("\x02")
                fields[name] = value
            if "f" not in fields or "l" not in fields or "t" not in fields:
                fail(f"{path} line {number} lacks a file, line or type field")
            points.append((fields, int(count)))
    return points


# Read the exclusion list: a file under rtl/, an optional line or line range, an anchor in double quotes, and a
# reason
def read_exclusions(path):
    exclusions = []
    with open(path, encoding="utf-8") as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line or line.startswith("#"):
                continue
            match = EXCLUSION.fullmatch(line)
            if not match:
                fail(f"exclusion on line {number} of {path} is not a location, a quoted anchor and a reason: {line}")
            where, anchor, reason = match.groups()
            file_name, _, lines = where.partition(":")
            if not file_name.startswith("rtl/") or not os.path.isfile(os.path.join(ROOT, file_name)):
                fail(f"exclusion on line {number} of {path} names no file under rtl/: {file_name}")
            first, last = 0, 1 << 30
            if lines:
                if not re.fullmatch(r"\d+(-\d+)?", lines):
                    fail(f"exclusion on line {number} of {path} gives no line or line range: {where}")
                low, _, high = lines.partition("-")
                first = int(low)
                last = int(high) if high else first
            try:
                pattern = re.compile(anchor, re.DOTALL | re.MULTILINE)
            except re.error as error:
                fail(f"exclusion on line {number} of {path} has an anchor that is no regular expression: {error}")
            exclusions.append({"file": file_name, "where": where, "whole": not lines, "first": first, "last": last,
                               "anchor": anchor, "pattern": pattern, "reason": reason, "line": number, "points": 0})
    return exclusions


# Give the text of lines low to high of a file, counted from 1, without the blank space around it
def range_text(text, low, high):
    return "\n".join(text[low - 1:high]).strip()


def range_ends(text, low, high):
    return f"line {low} '{text[low - 1].strip()}' to line {high} '{text[high - 1].strip()}'"


# Check that each exclusion still holds what its reason names. The text of a range must match the anchor from its
# first line to its last, and no shorter range inside it may, so a range that has moved, grown or shrunk fails. A
# whole file must contain the anchor.
def check_anchors(exclusions, path):
    for rule in exclusions:
        with open(os.path.join(ROOT, rule["file"]), encoding="utf-8") as handle:
            text = handle.read().splitlines()
        label = f"exclusion on line {rule['line']} of {path} ({rule['where']})"
        anchor = rule["pattern"]
        if rule["whole"]:
            if not anchor.search("\n".join(text)):
                fail(f"{label}: the file does not contain the anchor \"{rule['anchor']}\"")
            continue

        first, last = rule["first"], rule["last"]
        if first < 1 or last < first or last > len(text):
            fail(f"{label}: the range is not inside the file's {len(text)} lines")
        if not anchor.fullmatch(range_text(text, first, last)):
            fail(f"{label}: the range does not match the anchor \"{rule['anchor']}\", it runs from "
                 f"{range_ends(text, first, last)}")

        shorter = [(first, end) for end in range(first, last)] + [(start, last) for start in range(first + 1, last + 1)]
        for low, high in shorter:
            if anchor.fullmatch(range_text(text, low, high)):
                fail(f"{label}: the anchor \"{rule['anchor']}\" already matches from {range_ends(text, low, high)}, "
                     f"so the range holds more than it names")
    say(f"{len(exclusions)} exclusions hold their anchors")


# Read the known issues that cover a coverage shortfall, keyed by the names that start with coverage/
def read_known(path):
    known = {}
    if not os.path.isfile(path):
        return known
    with open(path, encoding="utf-8") as handle:
        for line in handle:
            words = line.strip().split(None, 1)
            if len(words) == 2 and words[0].startswith("coverage/"):
                known[words[0][len("coverage/"):]] = words[1]
    return known


# List the source lines of a line point: its S field, such as 12-15,18, or else its own line. A source line
# counts as covered when every line point that spans it was hit.
def source_lines(field, line):
    numbers = set()
    for part in filter(None, field.split(",")):
        low, _, high = part.partition("-")
        numbers.update(range(int(low), int(high or low) + 1))
    return numbers or {line}


# Read the tests whose failure is a known issue, as the known issues of each test folder
def read_failing(path):
    failing = {}
    if os.path.isfile(path):
        with open(path, encoding="utf-8") as handle:
            for line in handle:
                words = line.strip().split(None, 2)
                if len(words) == 3 and not words[0].startswith(("#", "coverage/")):
                    failing.setdefault(words[0], []).append(f"{words[1]}: {words[2]}")
    return failing


# Check that another checkout holds the same RTL and cover point sources as this one, file for file
def check_same_sources(checkout):
    for folder in ("rtl",) + tuple(name.rstrip("/") for name in COVER_FOLDERS):
        names = set()
        for base in (ROOT, checkout):
            for path in glob.glob(os.path.join(base, folder, "**", "*.sv"), recursive=True):
                names.add(os.path.relpath(path, base))
        for name in sorted(names):
            ours, theirs = os.path.join(ROOT, name), os.path.join(checkout, name)
            if not (os.path.isfile(ours) and os.path.isfile(theirs) and filecmp.cmp(ours, theirs, shallow=False)):
                fail(f"{name} differs between this checkout and {checkout}")
    say(f"{checkout} holds the same sources")


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def figure(hit, total):
    return f"{hit:5d}/{total:<5d} {percent(hit, total):5.1f}%"


# Give a source path as the counts hold it relative to the repository. A testbench that names its sources from
# its own folder leaves paths that start with ../ there. An absolute path must lie in this checkout or in one of the
# other checkouts given, because a point dropped for its path would count as neither hit nor missed.
def source_name(path, checkouts=(ROOT,)):
    if os.path.isabs(path):
        for checkout in checkouts:
            name = os.path.relpath(path, checkout)
            if not name.startswith("../"):
                return name
        fail(f"the counts name {path}, which lies outside {' and '.join(checkouts)} (see --other-checkout)")
    while path.startswith(("../", "./")):
        path = path.split("/", 1)[1]
    return path


# Name the unit of an RTL file: the primitives and macro models by folder, every other file by its qd_ prefix
def unit_of(file_name):
    folder = file_name.split("/")[1]
    if folder in ("prim", "models", "pkg"):
        return folder
    base = os.path.basename(file_name)[:-len(".sv")]
    return base.split("_")[1] if base.startswith("qd_") else base


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True, help="folder with one subfolder of count files a testbench")
    parser.add_argument("--benches", required=True, help="test folders, such as unit/crc, that must have counts")
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--known", required=True)
    parser.add_argument("--out", required=True)
    parser.add_argument("--target", type=float, default=90.0)
    parser.add_argument("--other-checkout", action="append", default=[],
                        help="another checkout of the same sources, whose absolute paths the counts may hold")
    args = parser.parse_args()
    checkouts = (ROOT,) + tuple(os.path.abspath(folder) for folder in args.other_checkout)
    for checkout in checkouts[1:]:
        check_same_sources(checkout)
    os.makedirs(args.out, exist_ok=True)

    # Check the exclusions against the sources
    exclusions = read_exclusions(args.exclusions)
    check_anchors(exclusions, os.path.relpath(args.exclusions, ROOT))

    # Check that every testbench left counts. A run stopped by a failed assertion writes none, so a folder with a
    # test whose failure is a known issue may have none.
    failing = read_failing(args.known)
    files = []
    for bench in args.benches.split():
        folder = os.path.join(args.data, os.path.basename(bench))
        found = sorted(glob.glob(os.path.join(folder, "*.dat")))
        if found:
            say(f"{bench}: {len(found)} count files")
        elif bench in failing:
            print(f"KNOWN ISSUE {bench} left no counts, its known issues: {'; '.join(failing[bench])}", flush=True)
        else:
            fail(f"no counts from {bench} in {folder}")
        files += found
    if not files:
        fail("no counts at all")

    # Keep the points of the RTL and of the checkers' cover properties, each source named relative to the
    # repository so that the annotation finds it
    inputs = os.path.join(args.out, "inputs")
    os.makedirs(inputs, exist_ok=True)
    for stale in glob.glob(os.path.join(inputs, "*.dat")):
        os.remove(stale)
    copies = []
    for index, path in enumerate(files):
        kept = []
        with open(path, encoding="utf-8", errors="surrogateescape") as handle:
            for line in handle:
                match = SOURCE_FIELD.search(line)
                if line.startswith("#"):
                    kept.append(line)
                elif match and source_name(match.group(1), checkouts).startswith(("rtl/",) + COVER_FOLDERS):
                    kept.append(line[:match.start(1)] + source_name(match.group(1), checkouts) + line[match.end(1):])
        copy = os.path.join(inputs, f"{index:05d}.dat")
        with open(copy, "w", encoding="utf-8", errors="surrogateescape") as handle:
            handle.writelines(kept)
        copies.append(copy)

    # Merge the counts
    merged = os.path.join(args.out, "merged.dat")
    say(f"merging {len(files)} count files into {merged}")
    result = run_tool(["verilator_coverage", "--write", merged] + [os.path.abspath(copy) for copy in copies])
    if result.returncode != 0 or not os.path.isfile(merged):
        print(result.stdout + result.stderr)
        fail("verilator_coverage could not merge the counts")

    # Annotate the sources for reading the misses
    annotated = os.path.join(args.out, "annotated")
    result = run_tool(["verilator_coverage", "--annotate", annotated, merged])
    if result.returncode != 0:
        print(result.stdout + result.stderr)
        fail("verilator_coverage could not annotate the sources")
    say(f"annotated sources in {annotated}")

    # Fold the points of every instance and testbench into one point a source location
    design = collections.defaultdict(int)
    spans = {}
    covers = collections.defaultdict(int)
    for fields, count in read_counts(merged):
        file_name = source_name(fields["f"])
        kind = fields["t"]
        line = int(fields["l"])
        if kind in (LINE, BRANCH) and file_name.startswith("rtl/"):
            key = (file_name, line, fields.get("n", ""), kind, fields.get("o", ""))
            design[key] = max(design[key], count)
            spans[key] = source_lines(fields.get("S", ""), line)
        elif kind == USER and file_name.startswith(COVER_FOLDERS):
            name = os.path.basename(file_name)[:-len(".sv")] + "." + fields.get("o", "cover") + f" (line {line})"
            covers[name] += count
    if not design:
        fail("the merged counts hold no line or branch point of a file under rtl/")

    # Leave out the excluded points
    tally = collections.defaultdict(lambda: [0, 0, 0, 0])
    lines = {}
    misses = []
    excluded = 0
    for (file_name, line, _, kind, comment), count in sorted(design.items()):
        rule = next((e for e in exclusions if e["file"] == file_name and e["first"] <= line <= e["last"]), None)
        if rule:
            rule["points"] += 1
            excluded += 1
            continue
        if kind == LINE:
            for number in spans[(file_name, line, _, kind, comment)]:
                lines[(file_name, number)] = lines.get((file_name, number), True) and count > 0
        else:
            tally[file_name][3] += 1
            if count:
                tally[file_name][2] += 1
        if not count:
            misses.append(f"{file_name}:{line} {kind} {comment}")
    for (file_name, _), hit in lines.items():
        tally[file_name][1] += 1
        if hit:
            tally[file_name][0] += 1
    for rule in exclusions:
        if rule["points"] == 0:
            fail(f"exclusion on line {rule['line']} of {args.exclusions} matches no point")
    say(f"{excluded} points excluded by {len(exclusions)} entries of {os.path.relpath(args.exclusions, ROOT)}")
    with open(os.path.join(args.out, "misses.txt"), "w", encoding="utf-8") as handle:
        handle.write("\n".join(misses) + "\n")

    # Report every file, every unit and the total
    say("per file, source lines then branch points")
    units = collections.defaultdict(lambda: [0, 0, 0, 0])
    total = [0, 0, 0, 0]
    for file_name in sorted(tally):
        counts = tally[file_name]
        print(f"  {file_name:34s} line {figure(counts[0], counts[1])}   branch {figure(counts[2], counts[3])}")
        for index in range(4):
            units[unit_of(file_name)][index] += counts[index]
            total[index] += counts[index]
    say("per unit, source lines then branch points")
    for unit in sorted(units):
        counts = units[unit]
        print(f"  {unit:34s} line {figure(counts[0], counts[1])}   branch {figure(counts[2], counts[3])}")
    line_percent = percent(total[0], total[1])
    branch_percent = percent(total[2], total[3])
    print(f"  {'total':34s} line {figure(total[0], total[1])}   branch {figure(total[2], total[3])}")
    print(f"COVERAGE line {line_percent:.1f}% branch {branch_percent:.1f}% target {args.target:.0f}%", flush=True)

    # Report the cover points
    if not covers:
        fail("the merged counts hold no cover point")
    known = read_known(args.known)
    unexpected = 0
    say(f"{len(covers)} cover points")
    for name in sorted(covers):
        label = name.split(" ")[0]
        if covers[name]:
            print(f"  HIT   {name} {covers[name]}")
        elif label in known:
            print(f"  MISS  {name}  known issue: {known[label]}")
        else:
            print(f"  MISS  {name}")
            unexpected += 1

    # Check the totals against the target
    for kind, value in (("line", line_percent), ("branch", branch_percent)):
        if value >= args.target:
            continue
        if kind in known:
            print(f"KNOWN ISSUE coverage/{kind}: {known[kind]}")
        else:
            say(f"{kind} coverage {value:.1f}% is below {args.target:.0f}%")
            unexpected += 1
    if unexpected:
        fail(f"{unexpected} shortfalls or missed cover points not listed in {os.path.relpath(args.known, ROOT)}")
    say("passed")


if __name__ == "__main__":
    main()
