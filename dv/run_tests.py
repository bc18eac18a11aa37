#!/usr/bin/env python3
# Test runner

import argparse
import concurrent.futures
import glob
import importlib.util
import os
import re
import signal
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree

ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
TEST_FOLDERS = ("dv/tests", "dv/unit")
RUNNING = re.compile(r"running (\S+)\.(\w+) \(\d+/\d+\)")
USES_COCOTB = re.compile(r"^\s*(import|from) (cocotb|pyuvm)\b", re.MULTILINE)
COCOTB = {}


def load_table(path):
    rows = []
    with open(path) as table:
        for line in table:
            words = line.split("#", 1)[0].split()
            if not words:
                continue
            if len(words) != 5:
                sys.exit(f"{path}: expected 5 columns: {line.strip()}")
            name, top, sources, modules, params = words
            rows.append({
                "name": name,
                "top": top,
                "sources": [] if sources == "-" else sources.split(","),
                "modules": modules,
                "params": dict(p.split("=", 1) for p in params.split(",")) if params != "-" else {},
            })
    return rows


def load_known(path):
    known = {}
    with open(path) as listing:
        for line in listing:
            line = line.strip()
            if line and not line.startswith("#"):
                key, _, reason = line.partition(" ")
                known[key] = reason.strip()
    return known


def row_modules(row):
    if row["modules"] == "-":
        return ["-"]
    found = sorted(m for pattern in row["modules"].split(",")
                   for m in glob.glob(os.path.join(ROOT, pattern)))

    # Leave modules without cocotb to the pytest rows, and the reverse
    return [m for m in found if bool(USES_COCOTB.search(open(m).read())) == (row["top"] != "-")]


def absolute_list(source, out):
    """Copy a file list with every path made absolute, so that a test can run in its own folder."""
    if not os.path.isfile(source):
        raise FileNotFoundError(f"missing file list {os.path.relpath(source, ROOT)}")
    words = []
    with open(source) as listing:
        for line in listing:
            words += re.split(r"//|#", line, maxsplit=1)[0].split()
    option = None
    for word in words:
        if option == "-f":
            absolute_list(os.path.join(ROOT, word), out)
        elif option:
            out += [option, os.path.join(ROOT, word)]
        elif word.startswith("+incdir+"):
            out.append("+incdir+" + "+".join(os.path.join(ROOT, d) for d in word[8:].split("+") if d))
        elif not word.startswith(("+", "-")):
            out.append(os.path.join(ROOT, word))
        elif word not in ("-f", "-v", "-y"):
            out.append(word)
        option = word if word in ("-f", "-v", "-y") and not option else None


def run_logged(command, cwd, env, log_path, timeout):
    with open(log_path, "w") as log:
        log.write("$ " + " ".join(command) + "\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, env=env, stdout=log, stderr=subprocess.STDOUT,
                                   stdin=subprocess.DEVNULL, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            return None


def cocotb_config(*words):
    return subprocess.run(["cocotb-config", *words], check=True, capture_output=True,
                          text=True).stdout.strip()


def test_env(row, module, seed, results):
    env = dict(os.environ)
    env["PYTHONPATH"] = os.pathsep.join([os.path.dirname(module), os.path.join(ROOT, "dv"),
                                         os.path.join(ROOT, "dv", "model"), ROOT,
                                         env.get("PYTHONPATH", "")])
    if row["top"] != "-":
        env.update({
            "COCOTB_TEST_MODULES": os.path.splitext(os.path.basename(module))[0],
            "COCOTB_TOPLEVEL": row["top"],
            "COCOTB_RANDOM_SEED": str(seed),
            "COCOTB_RESULTS_FILE": results,
            "COCOTB_ANSI_OUTPUT": "0",
            "PYGPI_PYTHON_BIN": COCOTB["python"],
            "GPI_USERS": f"{COCOTB['libpython']};{COCOTB['entry']}",
        })
    return env


def read_results(results):
    outcomes = {}
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        bad = case.find("failure")
        if bad is None:
            bad = case.find("error")
        if case.find("skipped") is not None:
            outcomes[case.get("name")] = (None, "skipped")
        elif bad is not None:
            outcomes[case.get("name")] = (False, (bad.get("message") or "failed").splitlines()[0][:160])
        else:
            outcomes[case.get("name")] = (True, "")
    return outcomes


def run_module(hook, row, sources, module, run_dir, args):
    """Run one test module and return its name, time, log and a list of (test, passed, detail)."""
    os.makedirs(run_dir, exist_ok=True)
    results = os.path.join(run_dir, "results.xml")
    if os.path.exists(results):
        os.remove(results)
    env = test_env(row, module, args.seed, results)
    if row["top"] == "-":
        command = [sys.executable, "-m", "pytest", "-q", "-p", "no:cacheprovider",
                   f"--junitxml={results}", module]
    else:
        command = hook.run(row["top"], sources, row["params"], run_dir, args.seed, module != "-")
    log_path = os.path.join(run_dir, "log.txt")
    start = time.time()
    code = run_logged(command, run_dir, env, log_path, args.timeout)
    seconds = time.time() - start
    name = row["top"] if module == "-" else os.path.splitext(os.path.basename(module))[0]
    errors = {}
    current = "(setup)"
    saw_pass = False

    # Charge each simulator error to the test that was running
    with open(log_path, errors="replace") as log:
        for line in log:
            found = RUNNING.search(line)
            if found:
                current = found.group(2)
            elif row["top"] != "-" and hook.ERROR_LINE.search(line):
                errors.setdefault(current, line.strip())
            elif line.strip() == "PASS":
                saw_pass = True

    if module == "-":
        outcomes = {"(testbench)": (True, "") if saw_pass else (False, "no PASS line")}
    elif os.path.exists(results):
        outcomes = read_results(results)
    else:
        outcomes = {} if code is None else {"(results)": (False, "no results file")}
    for test, line in errors.items():
        outcomes[test] = (False, line)
    if code is None:
        outcomes["(timeout)"] = (False, f"timed out after {args.timeout} s")
    elif code != 0 and not any(o[0] is False for o in outcomes.values()):
        outcomes["(exit)"] = (False, f"exit code {code}")
    if not outcomes:
        outcomes["(results)"] = (False, "no test ran")
    return name, seconds, log_path, [(f"{name}::{t}",) + o for t, o in outcomes.items()]


def prepare(row, modules, hook, args):
    """Write the row's absolute file list and build it once; return the list or an error."""
    build_dir = os.path.join(os.path.abspath(args.out), row["name"])
    os.makedirs(build_dir, exist_ok=True)
    if row["top"] == "-":
        return None, None
    sources = os.path.join(build_dir, "sources.f")
    try:
        words = []
        for source in row["sources"]:
            absolute_list(os.path.join(ROOT, source), words)
    except FileNotFoundError as missing:
        return None, str(missing)
    with open(sources, "w") as listing:
        listing.write("\n".join(words) + "\n")
    print(f"[{row['name']}] building {row['top']}", *(f"{k}={v}" for k, v in row["params"].items()),
          flush=True)
    log_path = os.path.join(build_dir, "build.log")
    code = run_logged(hook.build(row["top"], sources, row["params"], build_dir), build_dir,
                      dict(os.environ), log_path, args.timeout)
    if code != 0:
        return None, f"build failed, see {os.path.relpath(log_path, ROOT)}"
    return sources, None


def main():
    parser = argparse.ArgumentParser(description="Build and run the registered tests.")
    parser.add_argument("only", nargs="*", help="table rows or test modules to run (default all)")
    parser.add_argument("--hook", required=True, help="simulator hook module")
    parser.add_argument("--table", default=os.path.join(ROOT, "dv", "tests.txt"))
    parser.add_argument("--known", default=os.path.join(ROOT, "dv", "known_issues.txt"))
    parser.add_argument("--out", default=os.path.join(ROOT, "build", "test"))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=3600, help="seconds per test module")
    args = parser.parse_args()
    started = time.time()

    spec = importlib.util.spec_from_file_location("simulator", args.hook)
    hook = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(hook)
    COCOTB.update(python=cocotb_config("--python-bin"), libpython=cocotb_config("--libpython"),
                  entry=cocotb_config("--pygpi-entry-point"))
    known = load_known(args.known)
    rows = load_table(args.table)
    failures = []
    known_failed = []
    passed = 0
    skipped = 0
    jobs = []

    # Refuse test modules that no row runs
    registered = {m for row in rows for m in row_modules(row)}
    if not args.only:
        for folder in TEST_FOLDERS:
            for module in glob.glob(os.path.join(ROOT, folder, "**", "test_*.py"), recursive=True):
                if module not in registered:
                    print(f"FAIL {os.path.relpath(module, ROOT)} is in no row of the test table")
                    failures.append((os.path.relpath(module, ROOT), "not in the test table"))

    # Build each configuration once
    for row in rows:
        modules = row_modules(row)
        names = [os.path.splitext(os.path.basename(m))[0] for m in modules]
        if args.only and row["name"] not in args.only:
            modules = [m for m, n in zip(modules, names) if n in args.only]
            if not modules:
                continue
        if not modules:
            print(f"[{row['name']}] FAIL no test module matches {row['modules']}", flush=True)
            failures.append((f"{row['name']}::(modules)", "no test module"))
            continue
        sources, error = prepare(row, modules, hook, args)
        if error:
            print(f"[{row['name']}] FAIL {error}", flush=True)
            failures += [(f"{row['name']} {os.path.basename(m)}", error) for m in modules]
            continue
        for module in modules:
            run_name = os.path.splitext(os.path.basename(module))[0] if module != "-" else "sv"
            jobs.append((row, sources, module, os.path.join(os.path.abspath(args.out), row["name"],
                                                            run_name)))

    # Run the test modules
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_module, hook, *job, args): job for job in jobs}
        for done, future in enumerate(concurrent.futures.as_completed(futures), 1):
            row = futures[future][0]
            name, seconds, log_path, outcomes = future.result()
            bad = [o for o in outcomes if o[1] is False]
            good = [o for o in outcomes if o[1] is True]
            passed += len(good)
            skipped += sum(1 for o in outcomes if o[1] is None)
            print(f"[{done}/{len(jobs)}] {row['name']} {name}: {len(good)} passed, {len(bad)} failed"
                  f" in {seconds:.0f} s", flush=True)
            for test, _, detail in bad:
                if test in known:
                    known_failed.append((f"{row['name']} {test}", known[test]))
                    print(f"    known {test}: {detail}", flush=True)
                else:
                    failures.append((f"{row['name']} {test}", detail))
                    print(f"    FAIL {test}: {detail} ({os.path.relpath(log_path, ROOT)})", flush=True)
            for test in (o[0] for o in good if o[0] in known):
                print(f"    note: {test} passed but is listed as a known issue", flush=True)

    # Summarize
    print(f"ran {len(jobs)} test modules in {time.time() - started:.0f} s")
    for test, reason in known_failed:
        print(f"known failure: {test} ({reason})")
    for test, detail in failures:
        print(f"failed: {test} ({detail})")
    print(f"{passed} passed, {len(failures)} failed" + (f", {skipped} skipped" if skipped else ""))
    return 1 if failures or passed + len(known_failed) == 0 else 0


if __name__ == "__main__":
    sys.exit(main())
