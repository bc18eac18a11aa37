# Poppy hook for the test runner

import re
import subprocess

NAME = "poppy"

# Poppy prints each $error, $fatal and failed assertion at the start of a line
ERROR_LINE = re.compile(r"^(ERROR|FATAL): ")


def _common(top, sources, params):
    command = ["--timescale", "1ns/1ps", "--top", top, "-f", sources]
    for name, value in params.items():
        command.append(f"-G{name}={value}")
    return command


def _vpi_library():
    return subprocess.run(
        ["cocotb-config", "--lib-name-path", "vpi", "icarus"],
        check=True, capture_output=True, text=True).stdout.strip()


def build(top, sources, params, build_dir):
    """Command that elaborates the design once; Poppy compiles again at each run."""
    return ["poppy", "elab"] + _common(top, sources, params)


def run(top, sources, params, build_dir, seed, cocotb):
    command = ["poppy", "sim"] + _common(top, sources, params) + ["--seed", str(seed)]
    if cocotb:
        command += ["-vpi", _vpi_library()]
    return command
