#!/usr/bin/env python3
# Mutant runner

import argparse
import json
import os
import re
import shutil
import signal
import subprocess
import sys
import time

import draw

ROOT = draw.ROOT
sys.path.insert(0, os.path.join(ROOT, "dv"))
import run_tests  # noqa: E402

COPIED = ("rtl", "dv", "tools", "formal")
SUMMARY = re.compile(r"^(\d+) passed, (\d+) failed", re.MULTILINE)
SECONDS = re.compile(r"^\[\d+/\d+\] .* in (\d+) s$", re.MULTILINE)
ACCEPTED = ("waived", "equivalent")
TESTS = {r["name"]: r for r in run_tests.load_table(os.path.join(ROOT, "dv", "tests.txt"))}


def catching(row, tests):
    """Return the test table row's name, module path and test named by a row's catching test."""
    words = row["catching test"].split()
    if len(words) != 2 or words[0] not in tests:
        raise ValueError(f"catching test '{row['catching test']}' names no row of dv/tests.txt")
    table_row = tests[words[0]]
    if words[1] == "(testbench)":
        if table_row["modules"] != "-":
            raise ValueError(f"row {words[0]} has no SystemVerilog testbench")
        return words[0], "-", None
    module, _, test = words[1].partition("::")
    found = [m for m in run_tests.row_modules(table_row)
             if os.path.splitext(os.path.basename(m))[0] == module]
    if not found:
        raise ValueError(f"row {words[0]} runs no module {module}")
    return words[0], os.path.relpath(found[0], ROOT), test or None


def label(test):
    """The catching test as the test runner names it in its results; a whole module has no
    single result to take."""
    name_of_row, module, name = test
    if module == "-":
        return f"{name_of_row} {TESTS[name_of_row]['top']}::(testbench)"
    module = os.path.splitext(os.path.basename(module))[0]
    return f"{name_of_row} {module}::{name}" if name else f"{name_of_row} {module}"


def earlier_results(path, hook):
    """Passing tests of a test-runner run on this same tree and seed, with their times."""
    if not path or not os.path.exists(path):
        return {}
    with open(path) as listing:
        earlier = json.load(listing)
    if earlier.get("sources") != run_tests.source_digest() or earlier.get("seed") != 1 \
            or os.path.abspath(earlier.get("hook", "")) != hook:
        print(f"not reusing {os.path.relpath(path, ROOT)}: another tree, seed or simulator",
              flush=True)
        return {}
    return {name: result["seconds"] for name, result in earlier["tests"].items()
            if result["passed"] is True}


def copy_tree(folder):
    shutil.rmtree(folder, ignore_errors=True)
    for name in COPIED:
        shutil.copytree(os.path.join(ROOT, name), os.path.join(folder, name),
                        ignore=shutil.ignore_patterns("__pycache__", "*.pyc"))


def run_test(folder, test, hook, timeout):
    """Run one catching test in a copied tree; return (outcome, detail, seconds)."""
    name_of_row, module, name = test
    table_row = TESTS[name_of_row]
    params = ",".join(f"{k}={v}" for k, v in table_row["params"].items()) or "-"
    sources = ",".join(table_row["sources"]) or "-"
    table = os.path.join(folder, "mutant_tests.txt")
    with open(table, "w") as listing:
        listing.write(f"{table_row['name']} {table_row['top']} {sources} {module} {params}\n")
    known = os.path.join(folder, "no_known_issues.txt")
    open(known, "w").close()
    env = dict(os.environ)
    env.pop("COCOTB_TESTCASE", None)
    if name:
        env["COCOTB_TEST_FILTER"] = rf"(^|\.){name}$"
    else:
        env.pop("COCOTB_TEST_FILTER", None)
    command = [sys.executable, os.path.join(folder, "dv", "run_tests.py"), "--hook", hook,
               "--table", table, "--known", known, "--out", os.path.join(folder, "build", "test"),
               "--jobs", "1", "--split", "none", "--timeout", str(timeout), table_row["name"]]
    start = time.time()
    with run_tests.PRINTING:
        process = subprocess.Popen(command, cwd=folder, env=env, stdout=subprocess.PIPE,
                                   stderr=subprocess.STDOUT, stdin=subprocess.DEVNULL, text=True,
                                   start_new_session=True)
        run_tests.RUNNING_GROUPS.add(process.pid)
    try:
        output = process.communicate()[0]
    finally:
        run_tests.RUNNING_GROUPS.discard(process.pid)
    seconds = time.time() - start
    with open(os.path.join(folder, "run.log"), "w") as log:
        log.write(output)
    summary = SUMMARY.search(output)
    if "build failed" in output:
        return "build error", "the copy does not build", seconds
    if not summary:
        return "error", "the test runner printed no summary", seconds
    passed, failed = int(summary.group(1)), int(summary.group(2))
    failures = [line for line in output.splitlines() if line.startswith("failed: ")]
    if failed == 0 and passed > 0:
        return "survived", f"{passed} passed", seconds
    if failures and all("timed out after" in line for line in failures):
        return "time-out", f"timed out after {timeout} s", seconds
    if failed:
        first = next((f for f in failures if "timed out after" not in f), failures[0])
        return "killed", first[len("failed: "):][:120], seconds
    return "error", "no test ran", seconds


def run_clean(test, hook, timeout, out):
    """Run a catching test on its own unchanged copy."""
    folder = os.path.join(out, "clean", "-".join(os.path.splitext(os.path.basename(t))[0]
                                                  for t in test if t))
    copy_tree(folder)
    return run_test(folder, test, hook, timeout)


def run_row(row, test, hook, timeout, out):
    """Apply a row's fault to its own copy and run the catching test."""
    folder = os.path.join(out, row["id"])
    copy_tree(folder)
    number = draw.locate(row, folder)
    if number is None:
        return "line gone", "the old text is no longer in the file", 0.0
    path = os.path.join(folder, row["file:line"].rsplit(":", 1)[0])
    with open(path) as source:
        lines = source.readlines()
    indent = lines[number - 1][:len(lines[number - 1]) - len(lines[number - 1].lstrip())]
    lines[number - 1] = indent + row["new text"] + "\n"
    with open(path, "w") as source:
        source.writelines(lines)
    outcome, detail, seconds = run_test(folder, test, hook, timeout)
    if number != int(row["file:line"].rsplit(":", 1)[1]):
        detail += f" (line moved to {number})"
    return outcome, detail, seconds


def main():
    parser = argparse.ArgumentParser(description="Run the planted faults of the table against their tests.")
    parser.add_argument("only", nargs="*", help="units or row ids to run (default every row)")
    parser.add_argument("--hook", required=True, help="simulator hook module")
    parser.add_argument("--jobs", type=int, default=2, help="parallel runs")
    parser.add_argument("--timeout", type=int, help="seconds per run (default three times the clean run)")
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--reuse", default=os.path.join(ROOT, "build", "test", "results.json"),
                        help="test-runner results whose passing tests stand as clean runs")
    parser.add_argument("--record", action="store_true", help="write the results into the table")
    args = parser.parse_args()
    for number in (signal.SIGTERM, signal.SIGINT, signal.SIGHUP):
        signal.signal(number, run_tests.stop)
    hook = os.path.abspath(args.hook)
    out = os.path.abspath(args.out)
    started = time.time()

    rows, removed, drawn = draw.read_table()
    chosen = [r for r in rows if not args.only or r["id"] in args.only or r["unit"] in args.only]
    if not chosen:
        sys.exit("no table row matches " + " ".join(args.only))
    tests = TESTS
    results = {}
    wanted = {}
    for row in chosen:
        try:
            wanted[row["id"]] = catching(row, tests)
        except ValueError as problem:
            results[row["id"]] = ("error", str(problem), 0.0)
            print(f"{row['id']} {row['unit']}: error: {problem}", flush=True)

    # Take a catching test's clean run from the test run of this tree, else run it once
    times = run_tests.load_times(run_tests.TIMES)
    earlier = earlier_results(args.reuse, hook)
    pool = run_tests.Pool(max(1, args.jobs))
    clean = {}
    done = []

    def estimate(test):
        name = label(test)
        row_name, job = name.split(" ", 1)
        module = job.split("::")[0]
        parts = [s for (r, j), s in times.items() if r == row_name and j.startswith(module + "::")]
        return times.get((row_name, job)) or times.get((row_name, module)) \
            or (sum(parts) if "::" not in job and parts else 600)

    def cleaned(test, result):
        outcome, detail, seconds = result if not isinstance(result, Exception) else \
            ("error", f"the runner failed: {result}", 0.0)
        clean[test] = (outcome == "survived", seconds)
        print(f"clean run of {label(test)}: {'passes' if clean[test][0] else 'FAILS: ' + detail}"
              f" in {seconds:.0f} s", flush=True)

    for test in sorted(set(wanted.values()), key=str):
        if label(test) in earlier:
            clean[test] = (True, earlier[label(test)])
            print(f"clean run of {label(test)}: passed in the test run in {clean[test][1]:.0f} s",
                  flush=True)
        else:
            pool.add(("clean",) + test,
                     lambda test=test: run_clean(test, hook, args.timeout or 1800, out),
                     estimate(test), then=lambda result, test=test: cleaned(test, result))

    # Run each fault once its test's clean run has passed, the longest test first
    def fault(row, test):
        if not clean[test][0]:
            return "error", "its catching test fails without the fault", 0.0
        timeout = args.timeout or max(120, int(3 * clean[test][1]))
        return run_row(row, test, hook, timeout, out)

    def finished(row, result):
        if isinstance(result, Exception):
            result = ("error", f"the runner failed: {result}", 0.0)
        results[row["id"]] = result
        done.append(row["id"])
        outcome, detail, seconds = result
        print(f"[{len(done)}/{len(rows_run)}] {row['id']} {row['unit']} {row['file:line']}: "
              f"{outcome} in {seconds:.0f} s ({detail})", flush=True)

    rows_run = [row for row in chosen if row["id"] in wanted]
    for row in rows_run:
        test = wanted[row["id"]]
        after = [] if test in clean else [("clean",) + test]
        pool.add(row["id"], lambda row=row, test=test: fault(row, test), estimate(test),
                 after=after, then=lambda result, row=row: finished(row, result))
    pool.run()

    # Summarize, keeping waived and equivalent survivors
    counts = {}
    bad = []
    for row in chosen:
        outcome = results[row["id"]][0]
        if outcome == "survived" and row["result"].startswith(ACCEPTED):
            outcome = row["result"].split()[0].rstrip(":")
        counts[outcome] = counts.get(outcome, 0) + 1
        if outcome not in ("killed",) + ACCEPTED:
            bad.append(row["id"])
        if args.record:
            row["result"] = row["result"] if outcome in ACCEPTED else outcome
    waived = sum(1 for r in rows if r["result"].startswith("waived"))
    if waived > 2:
        bad.append(f"{waived} waived rows")
    if args.record:
        draw.write_table(rows, removed, drawn)
    with open(os.path.join(out, "results.txt"), "w") as listing:
        for row in chosen:
            listing.write(f"{row['id']} {row['unit']} {row['file:line']} {results[row['id']][0]}"
                          f" {results[row['id']][1]}\n")
    order = ["killed", "survived", "waived", "equivalent", "build error", "time-out", "line gone", "error"]
    print(f"mutants: {len(chosen)} rows, " + ", ".join(f"{counts[k]} {k}" for k in order if k in counts)
          + f", in {time.time() - started:.0f} s" + (f"; not accepted: {' '.join(bad)}" if bad else ""))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
