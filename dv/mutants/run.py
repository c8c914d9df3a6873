#!/usr/bin/env python3
# Mutant runs

import argparse
import concurrent.futures
import os
import re
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import ROOT, TABLE, read_table  # noqa: E402

# Copy the RTL, the testbenches, the tool include and the register header that the tests read
SOURCE_FOLDERS = ("rtl", "dv", "tools", "sw")

# Create the build folders that some test Makefiles write into without making them
BUILD_FOLDERS = ("build/prim", "build/lsm")

KEYS = ("id", "unit", "kind", "file", "line", "operator", "test", "old", "new")
FAILED_TALLY = re.compile(r"\b\d+ passed, (\d+) failed\b")


def make_copy(folder):
    shutil.rmtree(folder, ignore_errors=True)
    for name in SOURCE_FOLDERS:
        if os.path.isdir(os.path.join(ROOT, name)):
            shutil.copytree(os.path.join(ROOT, name), os.path.join(folder, name),
                            ignore=shutil.ignore_patterns("__pycache__"))
    for name in BUILD_FOLDERS:
        os.makedirs(os.path.join(folder, name), exist_ok=True)


# Run one make step of a test in a copy: its exit status, or None past the wall-clock limit
def make_step(folder, test, arguments, log, timeout):
    words = test.split()
    command = ["make", "--no-print-directory", "-C", os.path.join(folder, "dv", words[0])] + words[1:] + arguments
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    with open(log, "a") as handle:
        handle.write("$ " + " ".join(command) + "\n")
        handle.flush()
        process = subprocess.Popen(command, stdout=handle, stderr=subprocess.STDOUT, env=environment,
                                   start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            handle.write(f"stopped after {timeout} s\n")
            return None


# Build and run a test in a copy. The build step takes only the variables of the quick arguments. A tally with
# failures or a failed assertion fails the run, even where the testbench exits normally after it.
def build_and_run(folder, test, quick, log, timeout):
    status = make_step(folder, test, [word for word in quick if "=" in word] + ["build"], log, timeout)
    if status is None:
        return "time-out"
    if status != 0:
        return "no-build"
    start = os.path.getsize(log)
    status = make_step(folder, test, quick, log, timeout)
    if status is None:
        return "time-out"
    with open(log, errors="replace") as handle:
        handle.seek(start)
        output = handle.read()
    failed = any(int(count) for count in FAILED_TALLY.findall(output))
    return "failed" if status != 0 or failed or "%Error" in output or "Assertion failed" in output else "passed"


# Run a test in its own copy, unchanged or with one row applied
def job(name, test, quick, work, timeout, row=None):
    started = time.time()
    folder = os.path.join(work, name)
    log = folder + ".log"
    with open(log, "w") as handle:
        if row:
            handle.write(f"{row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")
    make_copy(folder)
    if row and not apply_row(folder, row, log):
        return "gone", time.time() - started
    result = build_and_run(folder, test, quick, log, timeout)
    shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    if row:
        result = {"passed": "survived", "failed": "killed"}.get(result, result)
    return result, time.time() - started


# Find the old text, spacing aside, at its line or at the nearest line after an edit above it, and replace it
def apply_row(folder, row, log):
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return False
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    old = row["old"].split()
    if number > len(lines) or lines[number - 1].split() != old:
        matches = sorted((abs(index + 1 - number), index + 1) for index, line in enumerate(lines)
                         if line.split() == old)
        if not matches or len(matches) > 1 and matches[0][0] == matches[1][0]:
            return False
        number = matches[0][1]
        with open(log, "a") as handle:
            handle.write(f"old text found at line {number}\n")
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    return True


# Mutant lines of the table as last committed, or None outside a git work tree
def committed_rows(path):
    result = subprocess.run(["git", "-C", ROOT, "show", "HEAD:" + os.path.relpath(path, ROOT)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    return {line for line in result.stdout.splitlines() if line.startswith("mutant\t")}


def main():
    parser = argparse.ArgumentParser(description="Run every mutant of the table against its test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1, help="rows run at once")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of each build and each run, s")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"), help="build folder")
    parser.add_argument("--full", action="store_true", help="run every test in full instead of its quick mode")
    parser.add_argument("names", nargs="*", help="rows to run (default: every row)")
    args = parser.parse_args()

    # Run only rows that are committed, because a row must be in the history before its first run
    args.work = os.path.abspath(args.work)
    table = read_table(TABLE)
    rows = [row for row in table["mutant"] if not args.names or row["id"] in args.names]
    committed = committed_rows(TABLE)
    if committed is not None:
        waiting = [row for row in rows if "\t".join(["mutant"] + [row[key] for key in KEYS]) not in committed]
        for row in waiting:
            print(f"mutants: {row['id']} is not committed yet and does not run")
        rows = [row for row in rows if row not in waiting]
    if not rows:
        print("mutants: no mutant rows to run")
        return 1
    tests = sorted({row["test"] for row in rows})
    quick = {test: [] if args.full else table["quick"].get(test, []) for test in tests}
    os.makedirs(args.work, exist_ok=True)
    print(f"mutants: {len(rows)} rows on {len(tests)} tests, {args.jobs} at once, "
          f"limit {args.timeout} s a step, copies in {os.path.relpath(args.work, ROOT)}")
    for test in tests:
        print(f"mutants: {test} runs " + (f"in quick mode ({' '.join(quick[test])})" if quick[test] else "in full"))

    # Skip the unchanged tests when make test has just passed on the same sources
    base_result = {}
    baselines = {test: "base-" + test.split()[0].replace("/", "-") for test in tests}
    if os.environ.get("QD_TESTS_PASSED") == "1":
        print("mutants: QD_TESTS_PASSED=1, so the unchanged tests are taken as passed")
        base_result = {test: "passed" for test in tests}
        baselines = {}

    # Run the unchanged tests and the mutants together, the top-level rows first because their build is longest
    started = time.time()
    result = {}
    seconds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {pool.submit(job, name, test, quick[test], args.work, args.timeout): ("base", test)
                for test, name in baselines.items()}
        for row in sorted(rows, key=lambda row: row["test"].split()[0] != "top"):
            jobs[pool.submit(job, row["id"], row["test"], quick[row["test"]], args.work, args.timeout,
                             row)] = ("row", row)
        for future in concurrent.futures.as_completed(jobs):
            kind, item = jobs[future]
            try:
                outcome, took = future.result()
            except OSError as error:
                outcome, took = f"error ({error})", 0.0
            elapsed = int(time.time() - started)
            if kind == "base":
                base_result[item] = outcome
                print(f"mutants: {item} unchanged {outcome} in {took:.0f} s ({elapsed} s)", flush=True)
            else:
                result[item["id"]] = outcome
                seconds[item["id"]] = took
                print(f"mutants: {item['id']} {item['unit']} {item['kind']} {item['operator']} {outcome} "
                      f"in {took:.0f} s ({elapsed} s)", flush=True)

    # Count only the mutants whose test passed unchanged
    killed = waived = failed = 0
    print("mutants: summary")
    for row in rows:
        outcome = result[row["id"]]
        if base_result[row["test"]] != "passed" and outcome in ("killed", "survived"):
            outcome = "no baseline"
        waiver = table["waive"].get(row["id"])
        note = ""
        if outcome == "killed":
            killed += 1
            note = "  (waiver can be removed)" if waiver else ""
        elif waiver and outcome == "survived":
            waived += 1
            note = f"  waived: {waiver}"
        else:
            failed += 1
            note = {"survived": "  needs a new test or an equivalence proof",
                    "gone": "  old text not found, the row must leave the table",
                    "no-build": "  the row must leave the table",
                    "no baseline": f"  {row['test']} fails unchanged"}.get(outcome, "")
        print(f"  {row['id']}  {row['unit']:6s} {row['kind']:8s} {row['test']:12s} {outcome:11s}"
              f"{seconds.get(row['id'], 0):5.0f} s{note}")
        print(f"       {row['file']}:{row['line']}  {row['new']}")
    for test, outcome in base_result.items():
        if outcome != "passed":
            print(f"mutants: {test} {outcome} on unchanged RTL, log {baselines[test]}.log")
    print(f"mutants: {int(time.time() - started)} s, logs in {os.path.relpath(args.work, ROOT)}/<id>.log")
    print(f"mutants: {killed} killed, {waived} waived, {failed} failed")
    return 1 if failed or any(outcome != "passed" for outcome in base_result.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
