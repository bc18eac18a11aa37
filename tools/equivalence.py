#!/usr/bin/env python3
# eqcheck hook: RTL reference, job file and proof of one netlist

import argparse
import re
import shutil
import subprocess
import sys
import time
from pathlib import Path

# Findings under which an x of the reference may take any value
X_KINDS = {"x", "undriven", "full_case", "parallel_case"}


def parse_arguments():
    parser = argparse.ArgumentParser(description="Prove a netlist equal to its RTL")
    parser.add_argument("--top", required=True)
    parser.add_argument("--files", required=True, help="file list of the RTL")
    parser.add_argument("--netlist", required=True)
    parser.add_argument("--out", required=True, help="folder of the check")
    parser.add_argument("--lib", action="append", default=[])
    parser.add_argument("--param", action="append", default=[])
    parser.add_argument("--blackbox", action="append", default=[], help="module kept as a black box")
    parser.add_argument("--stages", help="inner stages of the synthesis run that made the netlist")
    parser.add_argument("--budget", type=int, default=3600, help="wall-clock budget in seconds")
    parser.add_argument("--threads", type=int, default=3)
    return parser.parse_args()


def quoted(items):
    return "[" + ", ".join(f"'{item}'" for item in items) + "]"


def main():
    arguments = parse_arguments()
    out = Path(arguments.out).resolve()
    inputs = out / "in"

    # Start from an empty folder, with the inputs one folder below the checker's
    if out.exists():
        shutil.rmtree(out)
    inputs.mkdir(parents=True)
    shutil.copy(arguments.netlist, inputs / "net.v")
    if arguments.stages:
        shutil.copytree(arguments.stages, inputs / "stages")

    # Write the RTL as the reference
    print(f"equivalence {arguments.top}: writing the reference", flush=True)
    reference = inputs / "ref.v"
    findings = inputs / "ref.findings"
    command = ["gatesyn", "ref", "--top", arguments.top, "-o", str(reference),
               "--findings", str(findings), "-f", arguments.files]
    command += [f"-G{param}" for param in arguments.param]
    for box in arguments.blackbox:
        command += ["--blackbox", box]
    if arguments.blackbox:
        command.append("--boxes-by-parameters")
    for library in arguments.lib:
        command += ["--lib", library]
    result = subprocess.run(command, stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (out / "ref.log").write_text(result.stdout)
    if result.returncode != 0 or not reference.exists():
        print(result.stdout[-3000:])
        print(f"equivalence {arguments.top}: FAIL, no reference (exit {result.returncode})")
        return 1

    # Read the findings that decide how an x of the reference counts
    kinds = {line.split()[0] for line in findings.read_text().splitlines() if line.strip()}
    if "stop" in kinds:
        print(f"equivalence {arguments.top}: FAIL, the reference was refused")
        return 1
    golden_x = "dont_care" if kinds & X_KINDS else "free"
    if golden_x == "dont_care":
        print(f"equivalence {arguments.top}: the reference holds x ({', '.join(sorted(kinds & X_KINDS))}),"
              " so an x may take any value")

    # List every clock input of the top
    header = reference.read_text()
    clocks = sorted(set(re.findall(r"^\s*input\s+(?:\[[^\]]*\]\s*)?(\w*clk_i)\s*;", header, re.M)))
    if not clocks:
        print(f"equivalence {arguments.top}: FAIL, no clock input found in the reference")
        return 1

    # Write the job
    boxes = "in/ref.v.boxes"
    job = [
        "input_paths:",
        f"  - ['in/ref.v', '{boxes}']",
        f"  - ['in/net.v', '{boxes}']",
        f"verilog_design1_top: '{arguments.top}'",
        f"verilog_design2_top: '{arguments.top}'",
        f"liberty_files: {quoted(arguments.lib)}",
        "mode: replace",
        f"golden_x: {golden_x}",
        "coarse_cells: true",
        f"clock: {quoted(clocks)}",
        f"budget_wall_s: {arguments.budget}",
        f"threads: {arguments.threads}",
        "report_json: 'report.json'",
        "log_file: 'eqcheck.log'",
    ]
    if arguments.stages:
        job.append("hints: ['in/stages']")

    # Crossings between several clocks are left to the synchronizer wrappers' own checks
    if len(clocks) > 1:
        job.append("control_rule: off")
    (out / "job.yaml").write_text("\n".join(job) + "\n")

    # Prove; only exit 0 is a proof, and 2 is no answer
    print(f"equivalence {arguments.top}: proving the netlist against the RTL, clocks {', '.join(clocks)}",
          flush=True)
    start = time.monotonic()
    result = subprocess.run(["eqcheck", "--config", "job.yaml"], cwd=out,
                            stdout=subprocess.PIPE, stderr=subprocess.STDOUT, text=True)
    (out / "run.log").write_text(result.stdout)
    verdict = [line for line in result.stdout.splitlines() if "Verdict:" in line]
    print(verdict[-1].split("[eqcheck] ")[-1] if verdict else result.stdout[-2000:])
    (out / "exit_code").write_text(f"{result.returncode}\n")
    status = "PASS" if result.returncode == 0 else f"FAIL (exit {result.returncode})"
    print(f"equivalence {arguments.top}: {status} after {time.monotonic() - start:.0f} s")
    return 0 if result.returncode == 0 else 1


if __name__ == "__main__":
    sys.exit(main())
