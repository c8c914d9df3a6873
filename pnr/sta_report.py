#!/usr/bin/env python3
"""Results of the joined timing run"""

import argparse
import re
import sys
from pathlib import Path

CHECKS = ("setup", "hold")
SCOPES = ("between", "all")
NUMBER = r"-?\d+(?:\.\d+)?"

LINES = {
    "corner": re.compile(r"corner (\S+)"),
    "link": re.compile(r"link (\S+) (\S+) cells (\d+) pins (\d+) unread (\d+)"),
    "clock": re.compile(rf"clock (\S+) sinks (\d+) insertion ({NUMBER}) mean ({NUMBER}) delay ({NUMBER})"),
    "ports": re.compile(rf"ports delay ({NUMBER})"),
    "uncertainty": re.compile(rf"uncertainty ({NUMBER})"),
    "failing": re.compile(rf"failing (setup|hold) (\S+) (\S+) (\d+) ({NUMBER})"),
    "slack": re.compile(rf"slack (setup|hold) (between|all) ({NUMBER}) failing (\d+) (\S+) (\S+) (\S+) (\S+)"),
}
USAGE = re.compile(r"(\d+(?:\.\d+)?) (\d+)")


class ReportError(Exception):
    pass


def read_summary(path, corner, units):
    """Parse one corner's summary and check that it is whole"""
    if not path.is_file():
        raise ReportError(f"missing summary {path}")
    result = {"links": {}, "clocks": {}, "slacks": {}, "failing": []}
    for number, line in enumerate(path.read_text().splitlines(), 1):
        for kind, pattern in LINES.items():
            match = pattern.fullmatch(line.strip())
            if match:
                break
        else:
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
        if kind == "corner":
            result["corner"] = match[1]
        elif kind == "link":
            result["links"][match[1]] = (match[2], int(match[3]), int(match[4]), int(match[5]))
        elif kind == "clock":
            result["clocks"][match[1]] = (int(match[2]), float(match[3]), float(match[4]), float(match[5]))
        elif kind == "failing":
            result["failing"].append((match[1], match[2], match[3], int(match[4]), float(match[5])))
        elif kind in ("ports", "uncertainty"):
            result[kind] = float(match[1])
        else:
            result["slacks"][(match[1], match[2])] = {
                "slack": float(match[3]),
                "failing": int(match[4]),
                "from": match[5],
                "to": match[6],
                "start": match[7],
                "end": match[8],
            }
    if result.get("corner") != corner:
        raise ReportError(f"{path}: not a summary of {corner}")
    for key in ("ports", "uncertainty"):
        if key not in result:
            raise ReportError(f"{path}: no {key} line")
    for unit in units:
        if unit not in result["links"]:
            raise ReportError(f"{path}: no link line for {unit}")
        if unit not in result["clocks"]:
            raise ReportError(f"{path}: no clock line for {unit}")
    for check in CHECKS:
        for scope in SCOPES:
            if (check, scope) not in result["slacks"]:
                raise ReportError(f"{path}: no {check} slack {scope}")
    return result


def read_usage(path):
    """Seconds and peak memory of the run, as the timer of the make recipe wrote them"""
    if not path.is_file():
        raise ReportError(f"missing {path}")
    lines = [line for line in path.read_text().splitlines() if line.strip()]
    match = USAGE.fullmatch(lines[-1].strip()) if lines else None
    if not match:
        raise ReportError(f"{path}: cannot parse '{lines[-1] if lines else ''}'")
    return float(match[1]), int(match[2]) / 1024**2


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder of the run, a subfolder per corner")
    parser.add_argument("--corners", required=True, help="corners, parted by blanks")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()
    corners = args.corners.split()

    results = {}
    try:
        for corner in corners:
            folder = Path(args.work) / corner
            results[corner] = read_summary(folder / "summary.txt", corner, args.units)
            results[corner]["usage"] = read_usage(folder / "usage.txt")
    except ReportError as error:
        print(f"sta: FAILED: {error}")
        return 1

    first = results[corners[0]]
    cells = sum(first["links"][unit][1] for unit in args.units)
    print(f"sta: {len(args.units)} routed units, {cells} cells, joined by the top level")
    unread = [f"{unit} {first['links'][unit][3]}" for unit in args.units if first["links"][unit][3]]
    if unread:
        print(f"sta: outputs that the top level does not read: {', '.join(unread)}")

    print("sta: clock delay of each part (ps), set so that every part's median sink meets the latest")
    print(f"{'part':<10} {'sinks':>7}"
          + "".join(f" {'median ' + c:>10} {'mean ' + c:>8} {'delay ' + c:>9}" for c in corners))
    parts = list(first["clocks"])
    for part in parts:
        row = f"{part:<10} {first['clocks'][part][0]:>7}"
        for corner in corners:
            clock = results[corner]["clocks"].get(part)
            if clock is None:
                print(f"sta: FAILED: {part} has no clock line at {corner}")
                return 1
            row += f" {clock[1]:>10.1f} {clock[2]:>8.1f} {clock[3]:>9.1f}"
        print(row)
    print("sta: ports " + ", ".join(f"{results[c]['ports']:.1f} ps at {c}" for c in corners)
          + f", uncertainty between parts {first['uncertainty']:.1f} ps")

    print("sta: worst slack (ps) and failing endpoints")
    print(f"{'corner':<7} {'check':<6} {'between parts':>14} {'failing':>8} {'from':<10} {'to':<10} {'all paths':>10} "
          f"{'failing':>8} {'from':<10} to")
    failed = []
    for corner in corners:
        for check in CHECKS:
            between = results[corner]["slacks"][(check, "between")]
            whole = results[corner]["slacks"][(check, "all")]
            print(f"{corner:<7} {check:<6} {between['slack']:>14.1f} {between['failing']:>8} {between['from']:<10} "
                  f"{between['to']:<10} {whole['slack']:>10.1f} {whole['failing']:>8} {whole['from']:<10} {whole['to']}")
            for scope, figure in (("between parts", between), ("of all paths", whole)):
                if figure["slack"] < 0:
                    failed.append(f"{check} at {corner} {scope}, {figure['start']} to {figure['end']}")
    rows = [(corner, *row) for corner in corners for row in results[corner]["failing"]]
    if rows:
        print("sta: failing endpoints by the parts that launch and capture their worst paths")
        print(f"{'corner':<7} {'check':<6} {'from':<10} {'to':<10} {'endpoints':>9} {'worst':>8}")
        for corner, check, start, end, count, worst in rows:
            print(f"{corner:<7} {check:<6} {start:<10} {end:<10} {count:>9} {worst:>8.1f}")
    for corner in corners:
        seconds, gigabytes = results[corner]["usage"]
        print(f"sta: {corner} took {seconds:.0f} s, peak memory {gigabytes:.1f} GB")

    if failed:
        for item in failed:
            print(f"sta: negative slack, {item}")
        print("sta: FAILED")
        return 1
    print("sta: no negative slack at " + " or ".join(corners))
    return 0


if __name__ == "__main__":
    sys.exit(main())
