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


# Copy the sources a test needs into a fresh folder
def make_copy(folder):
    if os.path.exists(folder):
        shutil.rmtree(folder)
    os.makedirs(folder)
    for name in SOURCE_FOLDERS:
        if not os.path.isdir(os.path.join(ROOT, name)):
            continue
        shutil.copytree(os.path.join(ROOT, name), os.path.join(folder, name),
                        ignore=shutil.ignore_patterns("__pycache__"))
    for name in BUILD_FOLDERS:
        os.makedirs(os.path.join(folder, name), exist_ok=True)


# Environment variable that says the unchanged tests have just passed, so that their runs can be skipped
PASSED_VARIABLE = "QD_TESTS_PASSED"

# A tally line of a test runner, which ends every run
FAILED_TALLY = re.compile(r"\b\d+ passed, (\d+) failed\b")

# Wall-clock seconds of each row's last run, so that the slowest rows start first
TIMES_FILE = "seconds.tsv"


# Compile the Verilator models through ccache when it is installed. The copies differ only in their folder, so
# paths are taken relative to the work folder, and the headers are always just copied, so their times are ignored.
def cache_environment(work):
    if os.environ.get("OBJCACHE") is not None or not shutil.which("ccache"):
        return {}
    return {"OBJCACHE": "ccache",
            "CCACHE_DIR": os.path.join(work, "ccache"),
            "CCACHE_BASEDIR": work,
            "CCACHE_NOHASHDIR": "1",
            "CCACHE_SLOPPINESS": "pch_defines,time_macros,include_file_mtime,include_file_ctime"}


# Run one make step of a test in a copy: its exit status, or None past the wall-clock limit
def make_step(folder, test, arguments, log, timeout):
    words = test.split()
    command = ["make", "--no-print-directory", "-C", os.path.join(folder, "dv", words[0])] + words[1:] + arguments
    environment = {key: value for key, value in os.environ.items()
                   if key not in ("MAKEFLAGS", "MFLAGS", "MAKELEVEL", "MAKEOVERRIDES")}
    environment.update(cache_environment(os.path.dirname(folder)))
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


# Build and run a test in a copy and classify the outcome. The build step takes only the variables of the quick
# arguments, and the run step takes all of them, its target included.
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
    return "failed" if status != 0 or reports_failure(output) else "passed"


# Whether a run's output reports a failure that its exit status may hide: a tally with failures or a failed
# assertion, which some testbenches count and finish normally after
def reports_failure(output):
    if any(int(count) for count in FAILED_TALLY.findall(output)):
        return True
    return "%Error" in output or "Assertion failed" in output


def baseline_job(name, test, quick, work, timeout, keep):
    folder = os.path.join(work, name)
    log = folder + ".log"
    open(log, "w").close()
    make_copy(folder)
    result = build_and_run(folder, test, quick, log, timeout)
    if not keep:
        shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return result


# Apply one row to its own copy and run its test
def mutant_job(row, quick, work, timeout, keep):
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
    result = build_and_run(folder, row["test"], quick, log, timeout)
    if not keep:
        shutil.rmtree(os.path.join(folder, "build"), ignore_errors=True)
    return {"passed": "survived", "failed": "killed"}.get(result, result)


# Mutant lines of the table as last committed, or None outside a git work tree
def committed_rows(path):
    result = subprocess.run(["git", "-C", ROOT, "show", "HEAD:" + os.path.relpath(path, ROOT)],
                            capture_output=True, text=True)
    if result.returncode != 0:
        return None
    return {line for line in result.stdout.splitlines() if line.startswith("mutant\t")}


# Run a job and measure its wall-clock time
def timed(job, *arguments):
    start = time.time()
    outcome = job(*arguments)
    return outcome, time.time() - start


def main():
    parser = argparse.ArgumentParser(description="Run every mutant of the table against its test")
    parser.add_argument("-j", "--jobs", type=int, default=os.cpu_count() or 1,
                        help="rows run at once (a test build uses two threads, a run only one)")
    parser.add_argument("--timeout", type=int, default=900, help="wall-clock limit of each build and each run, s")
    parser.add_argument("--work", default=os.path.join(ROOT, "build", "mutants"), help="build folder")
    parser.add_argument("--table", default=TABLE, help="mutant table")
    parser.add_argument("--keep", action="store_true", help="keep the test builds of every copy")
    parser.add_argument("--full", action="store_true", help="run every test in full instead of its quick mode")
    parser.add_argument("--baseline", action="store_true",
                        help="only run the tests of the named units unchanged, to check that a share can be drawn")
    parser.add_argument("names", nargs="*", help="rows to run (default: every row), or units with --baseline")
    args = parser.parse_args()

    args.work = os.path.abspath(args.work)
    table = read_table(args.table)
    if args.baseline:
        rows = []
        tests = sorted({table["share"][unit]["test"] for unit in args.names or table["share"]})
    else:
        rows = [row for row in table["mutant"] if not args.names or row["id"] in args.names]

        # Run only rows that are committed, because a row must be in the history before its first run
        committed = committed_rows(args.table)
        if committed is not None:
            keys = ("id", "unit", "kind", "file", "line", "operator", "test", "old", "new")
            waiting = [row for row in rows if "\t".join(["mutant"] + [row[key] for key in keys]) not in committed]
            for row in waiting:
                print(f"mutants: {row['id']} is not committed yet and does not run")
            rows = [row for row in rows if row not in waiting]
        tests = sorted({row["test"] for row in rows})
        if not rows:
            print("mutants: no mutant rows to run")
            print("0 passed, 1 failed")
            return 1
    baselines = {test: "base-" + test.split()[0].replace("/", "-") for test in tests}
    quick = {test: [] if args.full else table["quick"].get(test, []) for test in tests}
    os.makedirs(args.work, exist_ok=True)
    print(f"mutants: {len(rows)} rows on {len(tests)} tests, {args.jobs} at once, "
          f"limit {args.timeout} s a step, copies in {os.path.relpath(args.work, ROOT)}")
    for test in tests:
        print(f"mutants: {test} runs " + (f"in quick mode ({' '.join(quick[test])})" if quick[test] else "in full"))

    # Skip the unchanged tests when they have just passed
    base_result = {}
    if os.environ.get(PASSED_VARIABLE) == "1" and not args.baseline:
        print(f"mutants: {PASSED_VARIABLE}=1, so the unchanged tests are taken as passed")
        base_result = {test: "passed" for test in tests}
        baselines = {}

    # Start the rows that took longest last time first. Rows not timed yet go first, those of the top-level test
    # ahead of the others, because its build is by far the longest.
    times_path = os.path.join(args.work, TIMES_FILE)
    last = {}
    if os.path.exists(times_path):
        with open(times_path) as handle:
            last = {fields[0]: float(fields[1]) for fields in (line.split() for line in handle) if len(fields) == 2}
    rows_by_time = sorted(rows, key=lambda row: (-last.get(row["id"], float("inf")), row["test"].split()[0] != "top"))

    # Run the unchanged tests and the mutants together
    started = time.time()
    result = {}
    seconds = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        jobs = {}
        for test, name in baselines.items():
            jobs[pool.submit(timed, baseline_job, name, test, quick[test], args.work, args.timeout,
                             args.keep)] = ("base", test)
        for row in rows_by_time:
            jobs[pool.submit(timed, mutant_job, row, quick[row["test"]], args.work, args.timeout,
                             args.keep)] = ("row", row)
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

    # Keep the row times for the next run's order
    if rows:
        last.update(seconds)
        with open(times_path, "w") as handle:
            handle.writelines(f"{name}\t{value:.0f}\n" for name, value in sorted(last.items()))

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
        print(f"  {row['id']}  {row['unit']:6s} {row['kind']:8s} {row['test']:12s} {outcome:11s}"
              f"{seconds.get(row['id'], 0):5.0f} s{note}")
        print(f"       {row['file']}:{row['line']}  {row['new']}")
    for test, outcome in base_result.items():
        if outcome != "passed":
            print(f"mutants: {test} {outcome} on unchanged RTL, log {baselines[test]}.log")
    print(f"mutants: {int(time.time() - started)} s, logs in {os.path.relpath(args.work, ROOT)}/<id>.log")
    print(f"{passed} passed, {failed} failed")
    return 1 if unwaived or any(outcome != "passed" for outcome in base_result.values()) else 0


if __name__ == "__main__":
    sys.exit(main())
