import fcntl
import hashlib
import json
import os
import re
import shlex
import shutil
import subprocess
import sys
import time
import zlib
from contextlib import contextmanager
from pathlib import Path
from xml.etree import ElementTree

from cocotb_tools.runner import Verilator, get_runner

REPO = Path(__file__).resolve().parents[2]
TESTS_DIR = REPO / "dv" / "tests"
MODEL_DIR = REPO / "dv" / "model"
MACRO_MODELS = sorted((REPO / "dv" / "sim_models").glob("RM_IHPSG13_*.sv"))

# Random initial state needs --x-initial unique; the plusarg picks the seed at run time.
BUILD_ARGS = ["--assert", "--x-assign", "unique", "--x-initial", "unique"]

# Coverage builds go to their own tree, so they never replace the plain models, and each run writes coverage.dat.
COVERAGE = os.environ.get("KAL_COVERAGE", "0") not in ("", "0")
COVERAGE_CONFIG = REPO / "dv" / "coverage" / "coverage.vlt"
COVER_DIR = REPO / "dv" / "coverage" / "bind"
if COVERAGE:
    SIM_ROOT = REPO / "build" / "coverage"
    BUILD_ARGS += ["--coverage-line", "--coverage-user"]
else:
    SIM_ROOT = REPO / "build" / "sim"
TIMESCALE = ("1ns", "1ps")

# Every model build compiles Verilator's runtime again, so objects are shared through ccache when it is installed.
if shutil.which("ccache"):
    os.environ.setdefault("OBJCACHE", "ccache")
    os.environ.setdefault("CCACHE_DIR", str(REPO / "build" / "ccache"))

# Each build compiles with four jobs, so the builds of every pytest worker hold one of a few slots to bound the
# compilers, and their memory, on the machine. The mutant copies share a pool of their own.
BUILD_SLOT_DIR = Path(os.environ.get("KAL_BUILD_SLOT_DIR", REPO / "build" / "slots"))
BUILD_SLOTS = max(1, int(os.environ.get("KAL_BUILD_SLOTS", "3")))

# The simulator inherits this process's sys.path as its PYTHONPATH.
for path in (TESTS_DIR, MODEL_DIR):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

# Verilator sets each clock's edge detector from the model's inner copy of the clock at the first evaluation, before it
# copies the random top-level port into it, so two random values that differ make a rising edge at time 0, before the
# testbench can drive reset. Every Verilator run therefore drives clk and rst_n low through VPI at start-up, ahead of
# that evaluation and of the first test. The list is the default start-up of cocotb 2.1 with this step added.
START_UP = (
    "cocotb_tools._coverage:start_cocotb_library_coverage",
    "cocotb.logging:_configure",
    "cocotb._init:init_package_from_simulation",
    "kal_sim:start_in_reset",
    "cocotb.regression:_run_regression",
)

# KAL_SEED replays one seed. Every run of another seed is passed over, conftest.py reports a test that has runs but
# none of that seed as skipped, and the session fails when no run at all had the seed.
REPLAY_SEED = os.environ.get("KAL_SEED", "").strip()

_built = {}
node = {"id": None, "seeds": [], "ran": []}  # pytest node of the current test, set by conftest.py


def read_filelist(name):
    """Source paths of rtl/<name>.f, relative to the repository root."""
    sources = []
    for line in (REPO / "rtl" / f"{name}.f").read_text().splitlines():
        line = line.split("//")[0].split("#")[0].strip()
        if line:
            sources.append(REPO / line)
    return sources


def start_in_reset():
    """Start-up step of the simulator's Python side, run before the first evaluation: clk and rst_n go low."""
    import cocotb
    from cocotb.handle import Immediate

    cocotb.top.clk.set(Immediate(0))
    cocotb.top.rst_n.set(Immediate(0))


def _verilator_version():
    return subprocess.run(["verilator", "--version"], capture_output=True, text=True, check=True).stdout.strip()


def _build_key(top, sources, parameters, defines, build_args):
    digest = hashlib.sha256()
    description = {
        "top": top,
        "parameters": {k: str(v) for k, v in sorted(parameters.items())},
        "defines": {k: str(v) for k, v in sorted(defines.items())},
        "build_args": list(build_args),
        "verilator": _verilator_version(),
        "sources": [str(s.relative_to(REPO)) if s.is_relative_to(REPO) else str(s) for s in sources],
    }
    digest.update(json.dumps(description, sort_keys=True).encode())
    for source in sources:
        digest.update(source.read_bytes())
    return digest.hexdigest()


@contextmanager
def _locked(path):
    path.parent.mkdir(parents=True, exist_ok=True)
    with open(path, "w") as handle:
        fcntl.flock(handle, fcntl.LOCK_EX)
        try:
            yield
        finally:
            fcntl.flock(handle, fcntl.LOCK_UN)


@contextmanager
def _build_slot():
    BUILD_SLOT_DIR.mkdir(parents=True, exist_ok=True)
    while True:
        for slot in range(BUILD_SLOTS):
            handle = open(BUILD_SLOT_DIR / f"{slot}.lock", "w")
            try:
                fcntl.flock(handle, fcntl.LOCK_EX | fcntl.LOCK_NB)
            except BlockingIOError:
                handle.close()
                continue
            try:
                yield
            finally:
                fcntl.flock(handle, fcntl.LOCK_UN)
                handle.close()
            return
        time.sleep(1.0)


def build(name, top, filelists=(), sources=(), parameters=None, defines=None, build_args=()):
    """Build the Verilator model build/sim/<name>/ once and reuse it while its inputs are unchanged.

    A name stands for one configuration: the same name with other sources or parameters is an error.
    """
    parameters = dict(parameters or {})
    defines = dict(defines or {})
    all_sources = list(MACRO_MODELS)
    for filelist in filelists:
        all_sources += [s for s in read_filelist(filelist) if s not in all_sources]
    all_sources += [Path(s).resolve() for s in sources if Path(s).resolve() not in all_sources]
    if COVERAGE:
        binds = [c for s in all_sources if (c := COVER_DIR / f"{s.stem}_cover.sv").exists()]
        all_sources = [COVERAGE_CONFIG] + all_sources + binds
    args = BUILD_ARGS + list(build_args)

    key = _build_key(top, all_sources, parameters, defines, args)
    if name in _built:
        if _built[name] != key:
            raise ValueError(f"build name {name} is already used by another configuration")
        return SIM_ROOT / name

    build_dir = SIM_ROOT / name
    stamp = build_dir / "kal_sim.stamp"
    with _locked(SIM_ROOT / f"{name}.lock"):
        current = stamp.read_text() if stamp.exists() else ""
        if current != key or not (build_dir / top).exists():
            if stamp.exists():
                stamp.unlink()
            runner = get_runner("verilator")
            with _build_slot():
                runner.build(
                    sources=all_sources,
                    hdl_toplevel=top,
                    parameters=parameters,
                    defines=defines,
                    build_args=args,
                    build_dir=build_dir,
                    timescale=TIMESCALE,
                    log_file=build_dir / "build.log",
                )
            stamp.write_text(key)
    _built[name] = key
    return build_dir


def _seed_for(text):
    return zlib.crc32(text.encode()) & 0x7FFFFFFF or 1


def replay_command(seed, env=None):
    """Shell command, from the repository root, that runs the current pytest node on this seed alone, with the
    variables of env set as well."""
    variables = f"KAL_SEED={seed}" + (" KAL_COVERAGE=1" if COVERAGE else "")
    variables += "".join(f" {name}={shlex.quote(str(value))}" for name, value in sorted((env or {}).items()))
    target = node["id"] or os.environ.get("PYTEST_CURRENT_TEST", "").rsplit(" ", 1)[0] or "<pytest node>"
    return f"{variables} python -m pytest '{target}'"


def _failures(results):
    """(tests, failures) of a cocotb results file, each failure as 'name (type: first line of its message)'."""
    tests = 0
    failures = []
    for case in ElementTree.parse(results).getroot().iter("testcase"):
        tests += 1
        for problem in case:
            if problem.tag in ("failure", "error"):
                message = (problem.get("message") or "").strip().splitlines()
                text = f"{problem.get('type') or problem.tag}: {message[0] if message else ''}"
                failures.append(f"{case.get('name')} ({text[:200]})")
    return tests, failures


def run(name, top, test_module, filelists=(), sources=(), parameters=None, defines=None, build_args=(),
        test_filter=None, seed=None, plusargs=(), extra_env=None, builder=None, replay_env=None):
    """Run the cocotb tests of test_module on model <name>, failing unless at least one test ran and none failed.

    test_filter is a regular expression searched in each cocotb test's full name. Each seed runs in its own folder
    run/<module>.<filter>/seed_<seed>/ of the model, so the log, results and coverage of every seed are kept.
    A model built elsewhere, such as a netlist, comes from builder, a function that returns its cocotb runner and
    build folder, and replay_env holds the variables that its replay command needs. Returns the log of the seed, or
    None when a replay of another seed passes this one over.
    """
    __tracebackhide__ = True
    label = re.sub(r"[^A-Za-z0-9_.-]", "_", f"{test_module}.{test_filter or 'all'}")
    if seed is None:
        seed = _seed_for(f"{name}:{label}")
    node["seeds"].append(seed)
    if REPLAY_SEED and seed != int(REPLAY_SEED, 0):
        return
    node["ran"].append(seed)

    if builder is None:
        build_dir = build(name, top, filelists, sources, parameters, defines, build_args)
        runner = get_runner("verilator")
    else:
        runner, build_dir = builder()
    test_dir = build_dir / "run" / label / f"seed_{seed}"
    log = test_dir / f"sim_{seed}.log"
    results = test_dir / "results.xml"
    results.unlink(missing_ok=True)

    # Under pytest the runner exits on a failing test and raises on a simulator that stops with an error, so both are
    # caught here and the results file and the log decide.
    verilator = isinstance(runner, Verilator)
    seed_plusargs = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"] if verilator else []
    start_env = {"PYGPI_USERS": ",".join(START_UP)} if verilator else {}
    exit_code = 0
    stopped = ""
    try:
        runner.test(
            test_module=test_module,
            hdl_toplevel=top,
            hdl_toplevel_lang="verilog",
            build_dir=build_dir,
            test_dir=test_dir,
            test_filter=test_filter,
            seed=seed,
            plusargs=[*seed_plusargs, *plusargs],
            extra_env={**start_env, **dict(extra_env or {})},
            results_xml=str(results),
            log_file=log,
        )
    except SystemExit as stop:
        exit_code = stop.code if isinstance(stop.code, int) else 1
    except RuntimeError as error:
        code = re.search(r"return code: (-?\d+)", str(error))
        exit_code = int(code.group(1)) if code else 1
        stopped = str(error)
    if exit_code and log.exists():
        errors = [line.strip() for line in log.read_text(errors="replace").splitlines() if "%Error" in line]
        stopped = errors[0] if errors else stopped

    where = f"{test_module} seed {seed} on {name}"
    shown_log = log.relative_to(REPO) if log.is_relative_to(REPO) else log
    replay = ((f"simulator: {stopped}\n" if stopped else "") +
              f"log {shown_log}\nreplay: {replay_command(seed, replay_env)}")
    assert results.exists(), f"{where}: the simulation ended without results (exit code {exit_code})\n{replay}"
    tests, failures = _failures(results)
    assert tests > 0, f"{where}: no cocotb test ran\n{replay}"
    assert not failures, (f"{where}: {len(failures)} of {tests} cocotb tests failed\n  " + "\n  ".join(failures) +
                          f"\n{replay}")
    assert exit_code == 0, f"{where}: the simulator exited with code {exit_code} after its tests passed\n{replay}"
    return log
