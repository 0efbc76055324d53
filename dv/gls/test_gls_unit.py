import os
import sys
from pathlib import Path

import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import get_runner

REPO = Path(__file__).resolve().parents[2]
for path in (REPO / "dv" / "tests", REPO / "dv" / "model"):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import kal_sim  # noqa: E402

UNIT = os.environ.get("KAL_GLS_UNIT", "kal_regs")
TEST_MODULE = os.environ.get("KAL_GLS_TEST", "test_regs")
NETLIST = Path(os.environ.get("KAL_GLS_NETLIST", REPO / "build" / "gls" / f"{UNIT}_flat.v"))
BUILD_DIR = Path(os.environ.get("KAL_GLS_BUILD", REPO / "build" / "gls" / f"sim_{UNIT}"))


# A unit netlist is small enough for the stock build, which makes every net public.
def test_gls_unit():
    if not NETLIST.exists():
        pytest.fail(f"{NETLIST} is missing, run make gls-unit UNIT={UNIT}")
    runner = get_runner("verilator")
    runner.build(
        sources=[*kal_sim.MACRO_MODELS, NETLIST],
        hdl_toplevel=UNIT,
        build_args=kal_sim.BUILD_ARGS + ["-Wno-lint", "-Wno-style"],
        build_dir=BUILD_DIR,
        timescale=kal_sim.TIMESCALE,
        log_file=BUILD_DIR / "build.log",
    )
    test_dir = BUILD_DIR / "run"
    results = test_dir / "results.xml"
    if results.exists():
        results.unlink()
    runner.test(
        test_module=TEST_MODULE,
        hdl_toplevel=UNIT,
        hdl_toplevel_lang="verilog",
        build_dir=BUILD_DIR,
        test_dir=test_dir,
        seed=31,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+31"],
        results_xml=str(results),
        log_file=test_dir / "sim.log",
    )
    tests, failed = get_results(results)
    assert tests > 0, f"no cocotb test of {TEST_MODULE} ran on the {UNIT} netlist"
    assert failed == 0, f"{failed} of {tests} cocotb tests of {TEST_MODULE} failed on the {UNIT} netlist"
