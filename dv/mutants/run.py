#!/usr/bin/env python3
# Mutant runs

import argparse
import concurrent.futures
import os
import shutil
import signal
import subprocess
import sys
import time

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
from draw import ROOT, TABLE, read_table  # noqa: E402

# Create the build folders that some test Makefiles write into without making them
BUILD_FOLDERS = ("build/prim", "build/lsm")


# Copy the sources a test needs into a fresh folder
def make_copy(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in ("rtl", "dv"):
        shutil.copytree(os.path.join(ROOT, name), os.path.join(folder, name),
                        ignore=shutil.ignore_patterns("__pycache__"))
    for name in BUILD_FOLDERS:
        os.makedirs(os.path.join(folder, name), exist_ok=True)


# Run one make step of a test in a copy: its exit status, or None past the wall-clock limit
def make_step(folder, test, target, log, timeout):
    words = test.split()
    command = ["make", "--no-print-directory", "-C", os.path.join(folder, "dv", words[0])] + words[1:]
    command += [target] if target else []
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


# Build and run a test in a copy and classify the outcome
def build_and_run(folder, test, log, timeout):
    status = make_step(folder, test, "build", log, timeout)
    if status is None:
        return "time-out"
    if status != 0:
        return "no-build"
    status = make_step(folder, test, None, log, timeout)
    if status is None:
        return "time-out"
    return "passed" if status == 0 else "failed"


def baseline_job(name, test, work, timeout, keep):
    folder = os.path.join(work, name)
    log = folder + ".log"
    open(log, "w").close()
    make_copy(folder)
    result = build_and_run(folder, test, log, timeout)
    if not keep:
        shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return result


# Apply one row to its own copy and run its test
def mutant_job(row, work, timeout, keep):
    folder = os.path.join(work, row["id"])
    log = folder + ".log"
    with open(log, "w") as handle:
        handle.write(f"{row['file']}:{row['line']}\n- {row['old']}\n+ {row['new']}\n")
    make_copy(folder)
    path = os.path.join(folder, row["file"])
    if not os.path.exists(path):
        return "gone"
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])

    # Find the old text, spacing aside, at its line or at the nearest line after an edit above it
    old = row["old"].split()
    if number > len(lines) or lines[number - 1].split() != old:
        matches = sorted((abs(index + 1 - number), index + 1) for index, line in enumerate(lines)
                         if line.split() == old)
        if not matches or len(matches) > 1 and matches[0][0] == matches[1][0]:
            return "gone"
        number = matches[0][1]
        with open(log, "a") as handle:
            handle.write(f"old text found at line {number}\n")
    line = lines[number - 1]
    lines[number - 1] = line[:len(line) - len(line.lstrip())] + row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))
    result = build_and_run(folder, row["test"], log, timeout)
    if not keep:
        shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return {"passed": "survived", "failed": "killed"}.get(result, result)


def main():
    parser = argparse.ArgumentParser(description="Run every mutant of the table against its test")
    parser.add_argument("-j", "--jobs", type=int, default=max(1, (os.cpu_count() or 2) // 2),
                        help="rows run at once (each test build uses two threads)")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of each build and each run, s")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"), help="build folder")
    parser.add_argument("--table", default=TABLE, help="mutant table")
    parser.add_argument("--keep", action="store_true", help="keep the test builds of every copy")
    parser.add_argument("--baseline", action="store_true",
                        help="only run the tests of the named units unchanged, to check that a share can be drawn")
    parser.add_argument("names", nargs="*", help="rows to run (default: every row), or units with --baseline")
    args = parser.parse_args()

    table = read_table(args.table)
    if args.baseline:
        rows = []
        tests = sorted({table["share"][unit]["test"] for unit in args.names or table["share"]})
    else:
        rows = [row for row in table["mutant"] if not args.names or row["id"] in args.names]
        tests = sorted({row["test"] for row in rows})
        if not rows:
            print("mutants: no mutant rows to run")
            print("0 passed, 1 failed")
            return 1
    baselines = {test: "base-" + test.split()[0].replace("/", "-") for test in tests}
    os.makedirs(args.work, exist_ok=True)
    print(f"mutants: {len(rows)} rows on {len(tests)} tests, {args.jobs} at once, "
          f"limit {args.timeout} s a step, copies in {os.path.relpath(args.work, ROOT)}")

    # Run the unchanged tests and the mutants together
    started = time.time()
    base_result = {}
    result = {}
    seconds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {}
        for test, name in baselines.items():
            jobs[pool.submit(baseline_job, name, test, args.work, args.timeout, args.keep)] = ("base", test)
        for row in rows:
            jobs[pool.submit(mutant_job, row, args.work, args.timeout, args.keep)] = ("row", row)
        for future in concurrent.futures.as_completed(jobs):
            kind, item = jobs[future]
            try:
                outcome = future.result()
            except OSError as error:
                outcome = f"error ({error})"
            elapsed = int(time.time() - started)
            if kind == "base":
                base_result[item] = outcome
                print(f"mutants: {item} unchanged {outcome} ({elapsed} s)", flush=True)
            else:
                result[item["id"]] = outcome
                seconds[item["id"]] = elapsed
                print(f"mutants: {item['id']} {item['unit']} {item['kind']} {item['operator']} {outcome} "
                      f"({elapsed} s)", flush=True)

    if args.baseline:
        passed = sum(outcome == "passed" for outcome in base_result.values())
        print(f"{passed} passed, {len(tests) - passed} failed")
        return 0 if passed == len(tests) else 1

    # Count only the mutants whose test passed unchanged
    passed = failed = unwaived = 0
    print("mutants: summary")
    for row in rows:
        outcome = result[row["id"]]
        if base_result[row["test"]] != "passed" and outcome in ("killed", "survived"):
            outcome = "no baseline"
        waiver = table["waive"].get(row["id"])
        note = ""
        if outcome == "killed":
            passed += 1
            note = "  (waiver can be removed)" if waiver else ""
        else:
            failed += 1
            if waiver and outcome == "survived":
                note = f"  waived: {waiver}"
            else:
                unwaived += 1
                note = {"survived": "  needs a new test or an equivalence proof",
                        "gone": "  old text not found, the row must leave the table",
                        "no-build": "  the row must leave the table",
                        "no baseline": f"  {row['test']} fails unchanged"}.get(outcome, "")
        print(f"  {row['id']}  {row['unit']:6s} {row['kind']:8s} {row['test']:12s} {outcome:11s}{note}")
        print(f"       {row['file']}:{row['line']}  {row['new']}")
    for test, outcome in base_result.items():
        if outcome != "passed":
            print(f"mutants: {test} {outcome} on unchanged RTL, log {baselines[test]}.log")
    print(f"mutants: {int(time.time() - started)} s, logs in {os.path.relpath(args.work, ROOT)}/<id>.log")
    print(f"{passed} passed, {failed} failed")
    return 1 if unwaived or any(outcome != "passed" for outcome in base_result.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
