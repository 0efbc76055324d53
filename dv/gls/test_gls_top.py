import os
import sys
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb_tools.check_results import get_results
from cocotb_tools.runner import Verilator

REPO = Path(__file__).resolve().parents[2]
GLS_DIR = REPO / "dv" / "gls"
for path in (REPO / "dv" / "tests", REPO / "dv" / "model", GLS_DIR):
    if str(path) not in sys.path:
        sys.path.insert(0, str(path))

import kal_sim  # noqa: E402
from kal_model import job as J  # noqa: E402
from kal_model.job import Candidate, PdcchJob  # noqa: E402
from kal_model.job_stim import SlotBuilder, random_payload  # noqa: E402
from test_top import RNTIS, SCRAMBLE, Scoreboard, post_pdcch, run_and_check, start_env  # noqa: E402

NETLIST = Path(os.environ.get("KAL_GLS_NETLIST", REPO / "build" / "gls" / "kal_top_flat.v"))
BUILD_DIR = Path(os.environ.get("KAL_GLS_BUILD", REPO / "build" / "gls" / "sim"))
BUILD_JOBS = int(os.environ.get("KAL_GLS_JOBS", "4"))
CONTROL_FILE = GLS_DIR / "kal_gls.vlt"
TOP = "kal_top"

# TEST


@cocotb.test()
async def pdcch_l8(dut):
    """One PDCCH job at L = 8 whose attempts end HIT, NO_HIT and EARLY_STOP, checked bit-exact against the model."""
    env = await start_env(dut, seed=31)
    rng = np.random.default_rng(31)
    board = Scoreboard(env)

    # A DCI to a listed RNTI, one to an RNTI that differs in its last bit only, and noise
    rntis = RNTIS[:2]
    cands = [
        Candidate(0, 1, 40, 0),
        Candidate(2, 1, 40, 1),
        Candidate(8, 1, 40, 2),
        Candidate(16, 3, 40, 3),
    ]
    slot = SlotBuilder(rng)
    slot.dci(cands[0], random_payload(rng, cands[0].a), rntis[0], SCRAMBLE[0], sigma=8.0)
    slot.dci(cands[1], random_payload(rng, cands[1].a), rntis[0] ^ 1, SCRAMBLE[1], sigma=8.0)
    slot.dci(cands[3], random_payload(rng, cands[3].a), rntis[1], SCRAMBLE[3], sigma=8.0)
    packet = slot.packet(1)
    await env.send(packet)

    await post_pdcch(env, board, PdcchJob(0x3001, rntis, cands, 8, 1, SCRAMBLE), packet.bank(), J.Config(),
                     "netlist L8")
    statuses = [attempt.status for attempt in board.expected[-1][1].attempts]
    for name in ("HIT", "NO_HIT", "EARLY_STOP"):
        assert J.ATT[name] in statuses, f"the model expects no {name} attempt: {statuses}"

    await run_and_check(env, board, 1)
    env.finish()
    cocotb.log.info(f"design matched the model on attempts {statuses} after {env.cycle} cycles")


# RUNNER


class NetlistVerilator(Verilator):
    """Verilator build that makes only the top ports public, because --public-flat-rw on a flat netlist of a
    million gates keeps every net and takes far longer to build."""

    def _build_command(self):
        commands = super()._build_command()
        commands[0] = [arg for arg in commands[0] if arg != "--public-flat-rw"]
        make = commands[1]
        make[make.index("-j") + 1] = str(BUILD_JOBS)
        return commands


def test_gls_top():
    if not NETLIST.exists():
        pytest.fail(f"{NETLIST} is missing, run make gls-netlist first")
    runner = NetlistVerilator()
    runner.build(
        sources=[CONTROL_FILE, *kal_sim.MACRO_MODELS, NETLIST],
        hdl_toplevel=TOP,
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
        test_module="test_gls_top",
        hdl_toplevel=TOP,
        hdl_toplevel_lang="verilog",
        build_dir=BUILD_DIR,
        test_dir=test_dir,
        seed=31,
        plusargs=["+verilator+rand+reset+2", "+verilator+seed+31"],
        results_xml=str(results),
        log_file=test_dir / "sim.log",
    )
    tests, failed = get_results(results)
    assert tests > 0, "no cocotb test ran on the netlist"
    assert failed == 0, f"{failed} of {tests} cocotb tests failed on the netlist, see {test_dir / 'sim.log'}"
