# Poppy hook for the test runner

import re
import subprocess

NAME = "poppy"

# Poppy prints each $error, $fatal and failed assertion at the start of a line
ERROR_LINE = re.compile(r"^(ERROR|FATAL): ")


def _common(top, sources, params, random_start):
    command = ["--timescale", "1ns/1ps", "--top", top, "-f", sources]
    for name, value in params.items():
        command.append(f"-G{name}={value}")

    # Start the design under test in random two-state values instead of X
    if random_start:
        modules, seed = random_start
        command.append(f"--two-state=random:{seed}")
        for module in [modules] if isinstance(modules, str) else modules:
            command += ["--two-state-module", module]
    return command


def _vpi_library():
    return subprocess.run(
        ["cocotb-config", "--lib-name-path", "vpi", "icarus"],
        check=True, capture_output=True, text=True).stdout.strip()


def build(top, sources, params, build_dir, random_start=None):
    """Command that elaborates the design once; Poppy compiles again at each run.

    random_start is None for the usual start from X, or (modules, seed) to start every instance
    of the named module, or of each module in a list, in random two-state values drawn from the
    seed.
    """
    return ["poppy", "elab"] + _common(top, sources, params, random_start)


def run(top, sources, params, build_dir, seed, cocotb, random_start=None):
    command = ["poppy", "sim"] + _common(top, sources, params, random_start) + ["--seed", str(seed)]
    if cocotb:
        command += ["-vpi", _vpi_library()]
    return command
