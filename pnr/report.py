#!/usr/bin/env python3
"""Layout results by unit"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")


class ReportError(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    return path.read_text()


def read_metrics(path):
    try:
        return json.loads(read_text(path))
    except json.JSONDecodeError as error:
        raise ReportError(f"{path}: not JSON ({error})") from None


def metric(metrics, key, path):
    if key not in metrics:
        raise ReportError(f"{path}: no {key}")
    return metrics[key]


def read_signoff(path):
    """Parse the hook's report: net counts, wiring faults and the worst slack of each check at each corner"""
    figures = {}
    for number, line in enumerate(read_text(path).splitlines(), 1):
        if not line.strip():
            continue
        words = line.split()
        if words[0] in ("nets", "routed", "wiring_faults") and len(words) == 2 and words[1].isdigit():
            figures[words[0]] = int(words[1])
            continue
        match = re.fullmatch(r"corner (\S+) (setup|hold) (-?\d+(?:\.\d+)?)", line.strip())
        if match:
            # A slack printed with a minus sign is negative, even where it rounds to zero
            slack = float(match[3])
            figures[(match[1], match[2])] = -1e-9 if match[3].startswith("-") and slack == 0 else slack
            continue
        raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    needed = ["nets", "routed", "wiring_faults"] + [(corner, check) for corner in CORNERS for check in CHECKS]
    for key in needed:
        if key not in figures:
            raise ReportError(f"{path}: no line for {key if isinstance(key, str) else ' '.join(key)}")
    return figures


def count_drc(path):
    """Count the violations in the router's DRC report, which is empty when there are none"""
    text = read_text(path)
    count = 0
    for number, line in enumerate(text.splitlines(), 1):
        if line.startswith("violation type:"):
            count += 1
        elif line and not line.startswith((" ", "\t", "srcs:", "bbox", "  ")):
            raise ReportError(f"{path}:{number}: cannot parse '{line}'")
    return count


# Stages whose timing repair inserts buffers, by the metric prefix of each
REPAIR_STAGES = {
    "setup": (("2_1_floorplan", "floorplan"), ("4_1_cts", "cts"), ("5_1_grt", "globalroute")),
    "hold": (("4_1_cts", "cts"), ("5_1_grt", "globalroute")),
}


def repair_buffers(logs, check):
    """Add up the buffers that the timing repair of each stage inserted for one check"""
    total = 0
    for stage, prefix in REPAIR_STAGES[check]:
        path = logs / f"{stage}.json"
        count = metric(read_metrics(path), f"{prefix}__design__instance__count__{check}_buffer", path)
        if not isinstance(count, int) or count < 0:
            raise ReportError(f"{path}: {check} buffer count '{count}' is not a count")
        total += count
    return total


def unit_result(work, unit):
    base = Path(work) / unit / "flow"
    logs = base / "logs" / "asap7" / unit / "base"
    reports = base / "reports" / "asap7" / unit / "base"
    route_json = logs / "5_2_route.json"
    final_json = logs / "6_report.json"
    route = read_metrics(route_json)
    final = read_metrics(final_json)
    signoff = read_signoff(reports / "6_signoff.rpt")
    drc_report = count_drc(reports / "5_route_drc.rpt")
    drc_metric = metric(route, "detailedroute__route__drc_errors", route_json)
    if drc_report != drc_metric:
        raise ReportError(f"{unit}: DRC report lists {drc_report} violations, the route log {drc_metric}")
    result = {
        "cells": metric(final, "finish__design__instance__count__stdcell", final_json),
        "area": metric(final, "finish__design__instance__area", final_json),
        "macros": metric(final, "finish__design__instance__count__macros", final_json),
        "nets": signoff["nets"],
        "routed": signoff["routed"],
        "wiring": signoff["wiring_faults"],
        "drc": drc_metric,
        "hold_buffers": repair_buffers(logs, "hold"),
        "setup_buffers": repair_buffers(logs, "setup"),
    }
    for corner in CORNERS:
        for check in CHECKS:
            result[f"{check}_{corner}"] = signoff[(corner, check)]
    result["clean"] = (
        result["routed"] == result["nets"]
        and result["wiring"] == 0
        and result["drc"] == 0
        and all(result[f"{check}_{corner}"] >= 0 for corner in CORNERS for check in CHECKS)
    )
    return result


def seconds(work, unit):
    path = Path(work) / unit / "seconds.txt"
    if not path.is_file():
        return "-"
    times = {}
    for line in path.read_text().splitlines():
        step, value = line.split()
        times[step] = int(value)
    return "+".join(str(times[step]) for step in ("synthesis", "layout") if step in times)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--work", required=True, help="folder of the units' runs")
    parser.add_argument("units", nargs="+")
    args = parser.parse_args()

    header = (
        f"{'unit':<10} {'cells':>7} {'area um2':>9} {'macros':>6} {'routed':>15} {'drc':>4} "
        f"{'setup WC':>9} {'hold WC':>8} {'setup BC':>9} {'hold BC':>8} {'hold buf':>8} {'setup buf':>9} "
        f"{'seconds':>9}  result"
    )
    print("pnr: results by unit (slack in ps)")
    print(header)
    failed = []
    for unit in args.units:
        try:
            r = unit_result(args.work, unit)
        except ReportError as error:
            print(f"{unit:<10} FAILED: {error}")
            failed.append(unit)
            continue
        routed = f"{r['routed']}/{r['nets']}"
        if r["wiring"]:
            routed += f" ({r['wiring']} open)"
        word = "clean" if r["clean"] else "FAILED"
        print(
            f"{unit:<10} {r['cells']:>7} {r['area']:>9.1f} {r['macros']:>6} {routed:>15} {r['drc']:>4} "
            f"{r['setup_WC']:>9.1f} {r['hold_WC']:>8.1f} {r['setup_BC']:>9.1f} {r['hold_BC']:>8.1f} "
            f"{r['hold_buffers']:>8} {r['setup_buffers']:>9} {seconds(args.work, unit):>9}  {word}"
        )
        if not r["clean"]:
            failed.append(unit)
    if failed:
        print(f"pnr: FAILED in {' '.join(failed)}")
        return 1
    print(f"pnr: all {len(args.units)} units clean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
