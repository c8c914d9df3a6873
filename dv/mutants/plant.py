#!/usr/bin/env python3
# Planted fault runs

import argparse
import concurrent.futures
import os
import shlex
import shutil
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import ROOT  # noqa: E402
from run import make_copy, make_step  # noqa: E402

TABLE = os.path.join(ROOT, "dv", "mutants", "planted.tsv")


def read_rows(path):
    rows = []
    with open(path) as handle:
        for line in handle:
            fields = line.rstrip("\n").split("\t")
            if not fields[0] or fields[0].startswith("#"):
                continue
            if len(fields) != 6:
                sys.exit(f"plant: row '{fields[0]}' has {len(fields)} fields, not 6")
            rows.append(dict(zip(("name", "catcher", "test", "file", "old", "new"), fields)))
    return rows


# Whether the output reports a failed assertion of the named checker
def checker_fired(output, checker):
    return any(checker in line and ("Assertion failed" in line or "%Error" in line or "Error:" in line)
               for line in output.splitlines())


# Build and run a test in a copy: its status and its output, or None past the limit
def run_test(folder, test, log, timeout):
    words = shlex.split(test)
    variables = [word for word in words[1:] if "=" in word]
    status = make_step(folder, words[0], variables + ["build"], log, timeout)
    if status is None:
        return "time-out", ""
    if status != 0:
        return "no-build", ""
    start = os.path.getsize(log)
    status = make_step(folder, words[0], words[1:], log, timeout)
    with open(log, errors="replace") as handle:
        handle.seek(start)
        output = handle.read()
    if status is None:
        return "time-out", output
    return ("failed" if status != 0 or "Assertion failed" in output else "passed"), output


def baseline_job(test, number, work, timeout):
    folder = os.path.join(work, f"base{number}-" + shlex.split(test)[0].replace("/", "-"))
    log = folder + ".log"
    open(log, "w").close()
    make_copy(folder)
    outcome, _ = run_test(folder, test, log, timeout)
    shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return outcome


# Plant one fault in its own copy and tell whether its catcher reported it
def fault_job(row, work, timeout):
    folder = os.path.join(work, row["name"])
    log = folder + ".log"
    with open(log, "w") as handle:
        handle.write(f"{row['file']}\n- {row['old']}\n+ {row['new']}\n")
    make_copy(folder)
    path = os.path.join(folder, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    found = [index for index, line in enumerate(lines) if line.strip() == row["old"]]
    if len(found) != 1:
        return "gone", 0
    line = lines[found[0]]
    lines[found[0]] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    outcome, output = run_test(folder, row["test"], log, timeout)
    shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    if outcome != "failed":
        return ("missed" if outcome == "passed" else outcome), found[0] + 1
    if row["catcher"] == "test" or checker_fired(output, row["catcher"]):
        return "caught", found[0] + 1
    return "other", found[0] + 1


def main():
    parser = argparse.ArgumentParser(description="Plant each named fault in a copy and run the test that holds "
                                                 "its checker")
    parser.add_argument("-j", "--jobs", type=int, default=2, help="copies built and run at once")
    parser.add_argument("--timeout", type=int, default=1800, help="wall-clock limit of each build and each run, s")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "plant"), help="build folder")
    parser.add_argument("names", nargs="*", help="faults to plant (default: every row)")
    args = parser.parse_args()

    args.work = os.path.abspath(args.work)
    rows = [row for row in read_rows(TABLE) if not args.names or row["name"] in args.names]
    unknown = set(args.names) - {row["name"] for row in rows}
    if unknown or not rows:
        sys.exit("plant: no such fault: " + " ".join(sorted(unknown)) if unknown else "plant: no fault to plant")
    tests = sorted({row["test"] for row in rows})
    os.makedirs(args.work, exist_ok=True)
    print(f"plant: {len(rows)} faults on {len(tests)} tests, {args.jobs} at once, copies in {args.work}",
          flush=True)

    # Run the unchanged tests beside the faults
    started = time.time()
    base = {}
    result = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {pool.submit(baseline_job, test, number, args.work, args.timeout): ("base", test)
                for number, test in enumerate(tests)}
        jobs.update({pool.submit(fault_job, row, args.work, args.timeout): ("fault", row) for row in rows})
        for future in concurrent.futures.as_completed(jobs):
            kind, item = jobs[future]
            elapsed = int(time.time() - started)
            if kind == "base":
                base[item] = future.result()
                print(f"plant: {item} unchanged {base[item]} ({elapsed} s)", flush=True)
            else:
                result[item["name"]] = future.result()
                print(f"plant: {item['name']} {result[item['name']][0]} ({elapsed} s)", flush=True)

    # Count a fault as caught only where its test passes unchanged
    caught = 0
    print("plant: summary")
    for row in rows:
        outcome, line = result[row["name"]]
        if base[row["test"]] != "passed":
            outcome = f"{outcome}, but the test {base[row['test']]} unchanged"
        caught += outcome == "caught"
        print(f"  {row['name']:20s} {row['catcher']:22s} {outcome:10s} {row['file']}:{line}")
    print(f"{caught} caught, {len(rows) - caught} not caught")
    return 0 if caught == len(rows) else 1


if __name__ == "__main__":
    sys.exit(main())
