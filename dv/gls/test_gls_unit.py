import os
from pathlib import Path

import pytest

# kal_gls puts the test and model folders on the path, so it is imported first.
from kal_gls import REPO, run_netlist
import kal_sim

UNIT = os.environ.get("KAL_GLS_UNIT", "kal_regs")
TEST_MODULE = os.environ.get("KAL_GLS_TEST", "test_regs")
NETLIST = Path(os.environ.get("KAL_GLS_NETLIST", REPO / "build" / "gls" / f"{UNIT}_flat.v"))
BUILD_DIR = Path(os.environ.get("KAL_GLS_BUILD", REPO / "build" / "gls" / f"sim_{UNIT}"))


# A unit netlist is small enough for the stock build, which makes every net public.
def test_gls_unit():
    if not NETLIST.exists():
        pytest.fail(f"{NETLIST} is missing, run make gls-unit UNIT={UNIT}")
    run_netlist(UNIT, TEST_MODULE, [*kal_sim.MACRO_MODELS, NETLIST], BUILD_DIR, f"{UNIT} netlist",
                build_args=["-Wno-lint", "-Wno-style"])
