#!/usr/bin/env python3
# Coverage report

import argparse
import fnmatch
import glob
import json
import os
import re
import sys

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HOOK = "verilator"
DATA = "coverage.dat"
DECLARED_COVER = re.compile(r"`AZ_COVER\(\s*(\w+)")
KNOWN_RECORDS = ("TN:", "BRDA:", "BRF:", "BRH:", "LF:", "LH:", "FN:", "FNDA:", "FNF:", "FNH:")

# Arms that Verilator files as line points: if-else-if chains and case items
CHAIN_ARMS = {"if", "elsif", "else", "case"}


class ReportError(Exception):
    pass


def relative(path):
    path = os.path.normpath(path if os.path.isabs(path) else os.path.join(ROOT, path))
    return os.path.relpath(path, ROOT)


def in_rtl(path):
    return path.startswith("rtl" + os.sep)


def read_lines(info_paths):
    """Return {(file, line): hit} from the DA records of lcov files."""
    lines = {}
    for info in info_paths:
        source = None
        with open(info) as records:
            for number, text in enumerate(records, 1):
                text = text.strip()
                if text.startswith("SF:"):
                    source = relative(text[3:])
                elif text.startswith("DA:"):
                    fields = text[3:].split(",")
                    if source is None or len(fields) < 2:
                        raise ReportError(f"{info}:{number}: unparsed record '{text}'")
                    key = (source, int(fields[0]))
                    lines[key] = lines.get(key, False) or int(fields[1]) > 0
                elif text == "end_of_record":
                    source = None
                elif text and not text.startswith(KNOWN_RECORDS):
                    raise ReportError(f"{info}:{number}: unparsed record '{text}'")
    return lines


def read_points(data_path):
    """Return the coverage points of a merged Verilator data file as dicts."""
    points = []
    with open(data_path, errors="replace") as data:
        for number, text in enumerate(data, 1):
            if text.startswith("#") or not text.strip():
                continue
            found = re.match(r"^C '(.*)' (\d+)$", text.rstrip("\n"))
            if not found:
                raise ReportError(f"{data_path}:{number}: unparsed point")
            fields = {}
            for item in found.group(1).split("\001")[1:]:
                key, _, value = item.partition("\002")
                fields[key] = value
            if not {"f", "l", "t", "o"} <= fields.keys():
                raise ReportError(f"{data_path}:{number}: point without file, line or type")
            fields["count"] = int(found.group(2))
            points.append(fields)
    return points


def point_lines(point):
    """Lines that a point's arm spans, or its own line where Verilator gives none."""
    span = point.get("S")
    if not span:
        return [int(point["l"])]
    lines = []
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines += range(int(first), int(last or first) + 1)
    return lines


def read_exclusions(path):
    """Return (number, file pattern, selector, reason) for each exclusion."""
    exclusions = []
    with open(path) as listing:
        for number, text in enumerate(listing, 1):
            text = text.strip()
            if not text or text.startswith("#"):
                continue
            words = text.split(None, 2)
            if len(words) < 3 or not words[2].strip():
                raise ReportError(f"{path}:{number}: expected a file, what to exclude and a reason")
            where = words[1]
            if where.startswith("/") and where.endswith("/") and len(where) > 2:
                selector = ("pattern", re.compile(where[1:-1]))
            elif where.startswith("function:") and re.fullmatch(r"\w+", where[9:]):
                selector = ("function", re.compile(rf"^\s*function\b.*\b{where[9:]}\s*\("))
            elif re.fullmatch(r"\d+(-\d+)?", where):
                first, _, last = where.partition("-")
                selector = ("lines", set(range(int(first), int(last or first) + 1)))
            else:
                raise ReportError(f"{path}:{number}: '{where}' is not N, N-M, /pattern/ or "
                                  "function:NAME")
            exclusions.append((number, words[0], selector, words[2]))
    return exclusions


def selected_lines(selector, text):
    """Line numbers that a selector takes, a function's running on to its endfunction."""
    kind, value = selector
    if kind == "lines":
        return value
    lines = set()
    inside = False
    for number, line in enumerate(text, 1):
        if not inside and value.search(line):
            inside = kind == "function"
            lines.add(number)
        elif inside:
            lines.add(number)
            inside = not re.match(r"^\s*endfunction\b", line)
    return lines


def read_source(name):
    with open(os.path.join(ROOT, name), errors="replace") as source:
        return source.read().splitlines()


def excluded_lines(exclusions, files):
    """Return {file: {line: number of the first exclusion that covers it}}."""
    result = {}
    sources = {}
    for number, pattern, selector, _ in exclusions:
        for name in files:
            if not fnmatch.fnmatch(name, pattern):
                continue
            if name not in sources:
                sources[name] = read_source(name)
            for line in selected_lines(selector, sources[name]):
                result.setdefault(name, {}).setdefault(line, number)
    return result


def read_results(path):
    """Return the Verilator rows of a test-runner run, their tests, the data file of each job of
    a row that counts coverage, and the rows built without coverage.

    Every job of a row that counts coverage must have left its data. A row that ran no job, a
    build that failed for one, leaves no results and counts as missing too."""
    with open(path) as listing:
        run = json.load(listing)
    for key in ("rows", "tests", "coverage"):
        if key not in run:
            raise ReportError(f"{path}: no '{key}' in the results of the test runner")
    problems = []
    if run.get("only") or run.get("filter") is not None:
        problems.append(f"{relative(path)} holds a run of part of the rows "
                        f"({' '.join(run.get('only') or [])} {run.get('filter') or ''})")
    rows = sorted(row for row, hook in run["rows"].items() if hook == HOOK)
    unknown = [row for row in rows if row not in run["coverage"]]
    if unknown:
        raise ReportError(f"{path}: no coverage setting for the rows {' '.join(unknown)}")
    uncounted = [row for row in rows if not run["coverage"][row]]
    tests = {name: result for name, result in run["tests"].items() if result.get("hook") == HOOK}
    data = []
    for row in rows:
        if row in uncounted:
            continue
        logs = sorted({r["log"] for name, r in tests.items() if name.split(" ", 1)[0] == row})
        if not logs:
            problems.append(f"row {row} ran in Verilator and left no result")
        for log in logs:
            found = os.path.join(os.path.dirname(os.path.join(ROOT, log)), DATA)
            if os.path.isfile(found):
                data.append(found)
            else:
                problems.append(f"no coverage data {relative(found)}")
    return rows, tests, data, problems, uncounted


def unit_of_files():
    """Map each RTL file to the unit file list that names it directly."""
    units = {}
    for listing in sorted(glob.glob(os.path.join(ROOT, "rtl", "*.f"))):
        name = os.path.splitext(os.path.basename(listing))[0]
        if name == "az_top":
            continue
        with open(listing) as words:
            for word in re.sub(r"//.*|#.*", "", words.read()).split():
                if word.endswith(".sv"):
                    units.setdefault(relative(word), name)
    return units


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description="Report the coverage of rtl/ against the target.")
    parser.add_argument("--results", required=True,
                        help="results of the test runner, whose Verilator jobs left the data")
    parser.add_argument("--list-data", action="store_true",
                        help="only print the data file of every Verilator job, one a line, and "
                        "fail when one is missing")
    parser.add_argument("--info", nargs="+", help="lcov files from verilator_coverage")
    parser.add_argument("--data", help="merged Verilator coverage data")
    parser.add_argument("--exclusions",
                        default=os.path.join(ROOT, "dv", "code_coverage", "exclusions.txt"))
    parser.add_argument("--target", type=float, help="percent of lines and branches")
    parser.add_argument("--uncovered", help="file to list every uncovered line and branch in")
    args = parser.parse_args()
    if not args.list_data and (not args.info or not args.data or args.target is None):
        parser.error("a report needs --info, --data and --target")
    try:
        if args.list_data:
            return list_data(args)
        return report(args)
    except (OSError, ReportError, ValueError) as error:
        print(f"FAIL {error}")
        return 1


def list_data(args):
    """Print the data files to merge, or the reasons why some are missing."""
    _, _, data, problems, _ = read_results(args.results)
    for problem in problems:
        print(f"FAIL {problem}", file=sys.stderr)
    print("\n".join(data))
    return 1 if problems or not data else 0


def report(args):
    """Print the figures and return 1 when the target is missed or anything is wrong."""
    problems = []

    # Read the inputs
    rows, tests, _, missing, uncounted = read_results(args.results)
    problems += missing
    lines = {k: v for k, v in read_lines(args.info).items() if in_rtl(k[0])}
    points = [p for p in read_points(args.data) if in_rtl(relative(p["f"]))]
    exclusions = read_exclusions(args.exclusions)
    passed = sum(1 for result in tests.values() if result["passed"] is True)
    failed = [name for name, result in tests.items()
              if result["passed"] is False and not result.get("known")]
    known = [name for name, result in tests.items()
             if result["passed"] is False and result.get("known")]
    print(f"tests under Verilator in {len(rows)} rows: {passed} passed, {len(failed)} failed, "
          f"{len(known)} known failures")
    if uncounted:
        print(f"rows built without coverage, whose tests count above but leave no data: "
              f"{' '.join(uncounted)}")
    for name in failed:
        print(f"  failed: {name}: {tests[name]['detail']}")
        problems.append(f"test failed under Verilator: {name}")
    for name in known:
        print(f"  known failure: {name} ({tests[name]['known']})")
    if passed == 0:
        problems.append("no test passed")

    # Collect branch arms and cover points, one per source location
    branches = {}
    covers = {}
    for point in points:
        name = relative(point["f"])
        if point["t"] == "branch" or (point["t"] == "line" and point["o"] in CHAIN_ARMS):
            key = (name, int(point["l"]), point.get("n", ""), point["o"])
            first = point_lines(point)[0]
            hit, _ = branches.get(key, (False, first))
            branches[key] = (hit or point["count"] > 0, first)
        elif point["t"] == "user":
            key = (name, point["o"])
            covers[key] = covers.get(key, 0) + point["count"]
    if not lines or not branches:
        print("FAIL no line or branch of rtl/ in the coverage data")
        return 1

    # Apply the exclusions
    files = sorted({k[0] for k in lines} | {k[0] for k in branches})
    excluded = excluded_lines(exclusions, files)
    matched = set()
    kept_lines = {}
    for (name, line), hit in lines.items():
        number = excluded.get(name, {}).get(line)
        if number:
            matched.add(number)
        else:
            kept_lines[(name, line)] = hit
    kept_branches = {}
    for key, (hit, first) in branches.items():
        name, decision = key[0], key[1]
        number = excluded.get(name, {}).get(decision) or excluded.get(name, {}).get(first)
        if number:
            matched.add(number)
        else:
            kept_branches[key] = hit

    # Refuse an exclusion that selects nothing, unless its file is simply not in this run
    on_disk = [relative(path) for path in
               glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)]
    for number, pattern, selector, _ in exclusions:
        if number in matched:
            continue
        measured = any(fnmatch.fnmatch(name, pattern) for name in files)
        present = [name for name in on_disk if fnmatch.fnmatch(name, pattern)]
        if not measured and any(selected_lines(selector, read_source(name)) for name in present):
            print(f"exclusion on line {number} ({pattern}) not applied, since no model that ran "
                  "holds its file")
        else:
            problems.append(f"exclusion on line {number} ({pattern}) matches no line or branch")

    # Count per file and per unit
    units = unit_of_files()
    table = {}
    for (name, _), hit in kept_lines.items():
        row = table.setdefault(name, [0, 0, 0, 0])
        row[0] += hit
        row[1] += 1
    for key, hit in kept_branches.items():
        row = table.setdefault(key[0], [0, 0, 0, 0])
        row[2] += hit
        row[3] += 1
    print(f"\n{'file':40} {'lines':>15} {'branches':>15}")
    unit_table = {}
    for name in sorted(table):
        row = table[name]
        print(f"{name:40} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}%"
              f" {row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%")
        unit = units.get(name, "az_top" if name != "rtl/az_pkg.sv" else "az_pkg")
        total = unit_table.setdefault(unit, [0, 0, 0, 0])
        for i in range(4):
            total[i] += row[i]
    print(f"\n{'unit':40} {'lines':>15} {'branches':>15}")
    for unit in sorted(unit_table):
        row = unit_table[unit]
        print(f"{unit:40} {row[0]:5}/{row[1]:<5} {percent(row[0], row[1]):5.1f}%"
              f" {row[2]:5}/{row[3]:<5} {percent(row[2], row[3]):5.1f}%")
    line_hit = sum(kept_lines.values())
    branch_hit = sum(kept_branches.values())
    line_total = percent(line_hit, len(kept_lines))
    branch_total = percent(branch_hit, len(kept_branches))
    print(f"\n{'total':40} {line_hit:5}/{len(kept_lines):<5} {line_total:5.1f}%"
          f" {branch_hit:5}/{len(kept_branches):<5} {branch_total:5.1f}%")
    print(f"excluded: {len(lines) - len(kept_lines)} lines and {len(branches) - len(kept_branches)}"
          f" branches by {len(matched)} of {len(exclusions)} exclusions")
    if line_total < args.target:
        problems.append(f"line coverage {line_total:.1f}% is under {args.target:g}%")
    if branch_total < args.target:
        problems.append(f"branch coverage {branch_total:.1f}% is under {args.target:g}%")

    # List what was missed
    if args.uncovered:
        with open(args.uncovered, "w") as listing:
            for (name, line), hit in sorted(kept_lines.items()):
                if not hit:
                    listing.write(f"{name}:{line}: line\n")
            for key, hit in sorted(kept_branches.items()):
                if not hit:
                    listing.write(f"{key[0]}:{key[1]}: branch {key[3]} (column {key[2]})\n")
        print(f"uncovered lines and branches listed in {relative(args.uncovered)}")

    # Check every cover point declared in the RTL
    print(f"\n{'cover point':60} {'hits':>10}")
    for path in sorted(glob.glob(os.path.join(ROOT, "rtl", "**", "*.sv"), recursive=True)):
        name = relative(path)
        with open(path, errors="replace") as source:
            text = source.read()

        # Search the whole file, since a formatted macro call can put its label on the next line
        for found in DECLARED_COVER.finditer(text):
            line = text.count("\n", 0, found.start()) + 1
            label = f"{name}:{line} {found.group(1)}"
            count = covers.get((name, found.group(1)))
            print(f"{label:60} {'not built' if count is None else count:>10}")
            if count is None:
                problems.append(f"cover point {label} is in no model that ran")
            elif count == 0:
                problems.append(f"cover point {label} was never hit")

    # Conclude
    print()
    for problem in problems:
        print(f"FAIL {problem}")
    if problems:
        return 1
    print(f"PASS lines {line_total:.1f}%, branches {branch_total:.1f}%, every cover point hit")
    return 0


if __name__ == "__main__":
    sys.exit(main())
