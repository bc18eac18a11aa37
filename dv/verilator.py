#!/usr/bin/env python3
# Verilator hook for the test runner

import fcntl
import hashlib
import os
import re
import shutil
import subprocess
import sys

NAME = "verilator"
ROOT = os.path.dirname(os.path.dirname(os.path.abspath(__file__)))
RTL = os.path.join(ROOT, "rtl") + os.sep
MAKE_JOBS = os.environ.get("VERILATOR_MAKE_JOBS", "2")
INITIAL_STATES = {"random": "2", "zero": "0"}

# Count line, branch and cover-point coverage unless told not to
COVERAGE = os.environ.get("VERILATOR_COVERAGE", "1") == "1"

# Build the full top level without coverage, because coverage makes its long tests about a third
# slower and its build half as long again, while the unit rows alone reach the target and hit
# every cover point
UNCOVERED_TOPS = ("az_tb",)

# Verilator prints each $error, $fatal and failed assertion with a % tag
ERROR_LINE = re.compile(r"%(Error|Fatal)\b")

VERILATOR_FLAGS = [
    "--timescale", "1ns/1ps", "--timing", "--assert",
    "--x-assign", "unique", "--x-initial", "unique",
    "-Wno-fatal", "-Wno-lint", "-Wno-style",
]
COVERAGE_FLAGS = ["--coverage-line", "--coverage-user"]

# Signals that unit tests force, by top level. Verilator refuses a VPI force on a signal that is
# not marked forceable, and cocotb drops that error, so the force would silently do nothing
FORCEABLE = {
    "az_acq": ("fwd_saturated", "inv_saturated"),
}

# Signals inside the design that tests read, as (module, signal), by top level. Only the top
# level's own signals are open to the tests otherwise, which lets Verilator inline the design
# and run several times faster
PUBLIC = {
    "az_acq": (("az_acq_feed", "busy_o"), ("az_acq_peak", "candidate_q")),
    "az_fe_capture_tb": (("az_fe", "discontinuity_cause_q"), ("az_fe", "fe_in_reset_o")),
    "tb_host": (("az_regs", "ring_drop_count_q"),),
    "az_corr_tb": (
        ("az_corr_slice", "refill_req_valid_o"), ("az_corr_slice", "refill_req_ready_i"),
        ("az_corr_slice", "refill_req_o"), ("az_corr_slice", "refill_rsp_valid_i"),
        ("az_corr_slice", "refill_rsp_context_i"),
        ("az_corr_control", "update_write"), ("az_corr_control", "p2_write"),
        ("az_corr_control", "p2_update_apply"), ("az_corr_control", "update_context"),
        ("az_corr_control", "p2_context_i"),
    ),
    "az_tb": (
        ("az_corr_slice", "refill_req_valid_o"), ("az_corr_slice", "refill_req_ready_i"),
        ("az_corr_slice", "refill_req_o"), ("az_corr_slice", "refill_rsp_valid_i"),
        ("az_corr_slice", "refill_rsp_i"),
    ),
}

# Top levels whose tests walk generate loops by index, which Verilator exports only when every
# signal is open; these designs are small
ALL_PUBLIC = ("az_ram_1p", "az_ram_1r1w")

# Compile the per-cycle code at -O1, since -O2 takes ten times as long on the inlined top level
# for no faster run, and leave the run-once initialization code unoptimized
CXX_OPTIMIZATION = ["OPT_FAST=-O1", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0"]

# Compile a model whose tests run only briefly unoptimized and as one file, which takes about a
# third of the processor time of the split -O1 build and no precompiled header. The run-time
# library keeps its -O1 objects
LIGHT_RUN_SECONDS = 60
LIGHT_OPTIMIZATION = ["OPT_FAST=-O0", "OPT_GLOBAL=-O1", "OPT_SLOW=-O0", "VM_PARALLEL_BUILDS=0"]


def counts_coverage(top):
    """Whether the model of a top level counts coverage, so that its jobs leave data."""
    return COVERAGE and top not in UNCOVERED_TOPS


def _flags(top):
    return VERILATOR_FLAGS + (COVERAGE_FLAGS if counts_coverage(top) else [])


def _optimization(run_seconds):
    light = run_seconds is not None and float(run_seconds) < LIGHT_RUN_SECONDS
    return LIGHT_OPTIMIZATION if light else CXX_OPTIMIZATION


def _cocotb(*words):
    return subprocess.run(["cocotb-config", *words], check=True, capture_output=True,
                          text=True).stdout.strip()


def _source_files(sources):
    """Return the design files and include folders named by an absolute file list."""
    files = []
    includes = []
    with open(sources) as listing:
        for word in listing.read().split():
            if word.startswith("+incdir+"):
                includes += [d for d in word[8:].split("+") if d]
            elif not word.startswith(("+", "-")):
                files.append(word)
    return files, includes


def _model_key(top, sources, params, optimization):
    """Hash everything that goes into a model, so that rows with the same design share it."""
    files, includes = _source_files(sources)
    digest = hashlib.sha256()
    version = subprocess.run(["verilator", "--version"], capture_output=True, text=True).stdout
    for word in [version, top, *_flags(top), *optimization, *FORCEABLE.get(top, ()),
                 *(f"{m}.{v}" for m, v in PUBLIC.get(top, ())), str(top in ALL_PUBLIC),
                 *sorted(f"{k}={v}" for k, v in params.items()), *files]:
        digest.update(word.encode() + b"\0")
    included = [os.path.join(folder, name) for folder in includes if os.path.isdir(folder)
                for name in sorted(os.listdir(folder)) if name.endswith((".svh", ".vh"))]
    for path in files + included:
        with open(path, "rb") as source:
            digest.update(source.read())
    return digest.hexdigest()[:16]


def _share_runtime(scratch, models):
    """Compile Verilator's run-time objects once for each set of model settings, and copy them
    into every later model folder of that set.

    They take about 45 processor-seconds a model, far more than a small unit's own code. The
    copies are dated after the model's makefile, so that make takes them as built."""
    settings = []
    with open(os.path.join(scratch, "Vtop_classes.mk")) as classes:
        for line in classes:
            if not line.startswith(("VM_CLASSES", "VM_SUPPORT", "  Vtop")):
                settings.append(line.strip())
    objects = [word + ".o" for word in " ".join(settings).split()
               if word.startswith("verilated")]
    digest = hashlib.sha256("\0".join(settings + CXX_OPTIMIZATION).encode())
    runtime = os.path.join(models, f"runtime-{digest.hexdigest()[:16]}")
    with open(f"{runtime}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not os.path.isdir(runtime):
            subprocess.run(["make", "-j", MAKE_JOBS, "-C", scratch, "-f", "Vtop.mk",
                            *CXX_OPTIMIZATION, *objects], check=True, stdout=subprocess.DEVNULL)
            os.makedirs(f"{runtime}.partial", exist_ok=True)
            for name in objects:
                shutil.copyfile(os.path.join(scratch, name), os.path.join(f"{runtime}.partial", name))
            os.rename(f"{runtime}.partial", runtime)
            return
    made = os.stat(os.path.join(scratch, "Vtop.mk")).st_mtime
    for name in objects:
        copy = os.path.join(scratch, name)
        shutil.copyfile(os.path.join(runtime, name), copy)
        os.utime(copy, (made + 1, made + 1))


def _build_model(top, sources, params, build_dir, optimization):
    """Verilate and compile as cocotb's Verilator flow does, or reuse a model already built."""
    models = os.path.join(os.path.dirname(os.path.abspath(build_dir)), "models")
    model = os.path.join(models, f"{top}-{_model_key(top, sources, params, optimization)}")
    link = os.path.join(build_dir, "model")
    os.makedirs(models, exist_ok=True)

    # Hold a lock on the model while checking and building it, because rows with the same design
    # can start their builds at once and would otherwise share one scratch folder
    with open(f"{model}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if os.path.isfile(os.path.join(model, top)):
            print(f"reusing {os.path.relpath(model, ROOT)}", flush=True)
        else:
            scratch = f"{model}.partial"
            subprocess.run(["rm", "-rf", scratch], check=True)
            os.makedirs(scratch)

            # Count coverage in the RTL only, and open the top level's signals and the listed
            # inner ones to the testbench
            files, _ = _source_files(sources)
            config = os.path.join(scratch, "config.vlt")
            with open(config, "w") as vlt:
                vlt.write("`verilator_config\n")
                if counts_coverage(top):
                    for path in files:
                        if not path.startswith(RTL):
                            vlt.write(f'coverage_off -file "{path}"\n')
                if top not in ALL_PUBLIC:
                    vlt.write(f'public_flat_rw -module "{top}" -var "*"\n')
                for module, name in PUBLIC.get(top, ()):
                    vlt.write(f'public_flat_rw -module "{module}" -var "{name}"\n')
                for name in FORCEABLE.get(top, ()):
                    vlt.write(f'forceable -module "{top}" -var "{name}"\n')

            # Verilate from a copy of the file list, because the compiler's make rules cannot
            # take the colon of a row folder such as ROW:rand
            listing = os.path.join(scratch, "sources.f")
            shutil.copyfile(sources, listing)

            # Verilate with cocotb's main loop and VPI library
            library = _cocotb("--lib-dir")
            command = ["verilator", "-cc", "--exe", "-Mdir", scratch, "--top-module", top,
                       "--vpi", "--prefix", "Vtop", "-o", top,
                       "-LDFLAGS", f"-Wl,-rpath,{library} -L{library} -lcocotbvpi_verilator",
                       *_flags(top), *(["--public-flat-rw"] if top in ALL_PUBLIC else []),
                       *(f"-G{k}={v}" for k, v in params.items()),
                       config,
                       os.path.join(_cocotb("--share"), "lib", "verilator", "verilator.cpp"),
                       "-f", listing]
            print("$ " + " ".join(command), flush=True)
            subprocess.run(command, check=True)

            # Compile the model, with the run-time library that models of the same settings share
            _share_runtime(scratch, models)
            print("compiling with " + " ".join(optimization), flush=True)
            subprocess.run(["make", "-j", MAKE_JOBS, "-C", scratch, "-f", "Vtop.mk",
                            *optimization], check=True, stdout=subprocess.DEVNULL)
            os.rename(scratch, model)
            print(f"built {os.path.relpath(model, ROOT)}", flush=True)

    # Point the row at its model
    if os.path.lexists(link):
        os.remove(link)
    os.symlink(model, link)


def _run_model(binary, seed, cocotb, coverage, state=None):
    """Start a test, with random initial state unless told otherwise, and with a fresh coverage
    file when counting coverage."""
    env = dict(os.environ)
    state = state or env.get("VERILATOR_INITIAL_STATE", "random")
    if state not in INITIAL_STATES:
        sys.exit(f"VERILATOR_INITIAL_STATE must be {' or '.join(INITIAL_STATES)}, not {state}")
    print(f"initial state {state}, seed {seed}", flush=True)

    # Run a testbench without cocotb with no GPI users, so that cocotb's library only logs that
    # it has none and loads no test module
    if not cocotb:
        for name in ("GPI_USERS", "COCOTB_TEST_MODULES"):
            env.pop(name, None)
    else:
        env.setdefault("COCOTB_TRUST_INERTIAL_WRITES", "1")

    # Keep running after an assertion fails, so that the remaining tests still run and count
    arguments = [binary, f"+verilator+rand+reset+{INITIAL_STATES[state]}",
                 f"+verilator+seed+{seed}", "+verilator+error+limit+10000"]
    if os.path.exists("coverage.dat"):
        os.remove("coverage.dat")
    if coverage:
        arguments.append(f"+verilator+coverage+file+{os.path.abspath('coverage.dat')}")
    os.execvpe(binary, arguments, env)


def build(top, sources, params, build_dir, random_start=None, run_seconds=None):
    """Command that builds the row's model once; the start state is chosen at each run.
    run_seconds is the processor time that the tests of every row on this model are expected to
    take, or None where that is unknown."""
    return [sys.executable, os.path.abspath(__file__), "build", top, sources, build_dir,
            ",".join(_optimization(run_seconds)), *(f"{k}={v}" for k, v in params.items())]


def run(top, sources, params, build_dir, seed, cocotb, random_start=None):
    """Command that runs one test module, in its own folder. random_start is None for the start
    state of VERILATOR_INITIAL_STATE and the run's seed, or (modules, seed) for a random start
    of every variable from that seed, whatever the modules."""
    binary = os.path.join(os.path.dirname(sources), "model", top)
    state = ["random"] if random_start else []
    return [sys.executable, os.path.abspath(__file__), "run", binary,
            str(random_start[1] if random_start else seed), "1" if cocotb else "0",
            "1" if counts_coverage(top) else "0", *state]


if __name__ == "__main__":
    if sys.argv[1] == "build":
        _build_model(sys.argv[2], sys.argv[3],
                     dict(word.split("=", 1) for word in sys.argv[6:]), sys.argv[4],
                     sys.argv[5].split(","))
    elif sys.argv[1] == "run":
        _run_model(sys.argv[2], int(sys.argv[3]), sys.argv[4] == "1", sys.argv[5] == "1",
                   *sys.argv[6:7])
    else:
        sys.exit(f"unknown step {sys.argv[1]}")
