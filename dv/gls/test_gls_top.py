import os
from pathlib import Path

import cocotb
import numpy as np
import pytest
from cocotb.triggers import ClockCycles

# kal_gls puts the test and model folders on the path, so it is imported first.
from kal_gls import CONTROL_FILE, LINT_WAIVERS, REPO, SEED, check_parameters, rtl_with_netlists, run_netlist
import kal_sim
from kal_model import job as J
from kal_model.encoder import uci_layout, uci_pc_counts
from kal_model.job import Candidate, PdcchJob, UciJob
from kal_model.job_stim import SlotBuilder, random_payload
from test_top import RNTIS, SCRAMBLE, Scoreboard, address_field, check_uci_frame, junk, post_pdcch, run_and_check, \
    start_env

NETLIST = Path(os.environ.get("KAL_GLS_NETLIST", REPO / "build" / "gls" / "kal_top_flat.v"))
BUILD_JOBS = int(os.environ.get("KAL_GLS_JOBS", "4"))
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


@cocotb.test()
async def uci_crc11_crc6(dut):
    """A CRC-11 UCI job, a CRC-6 job with PC bits and two jobs of two code blocks, under backpressure on
    m_axis_uci, each packet and result checked bit-exact against the model."""
    env = await start_env(dut, seed=37, backpressure=0.3)
    rng = np.random.default_rng(37)
    board = Scoreboard(env)

    # (tag, A, E) with N from the selection rule
    jobs = [(0x3101, 200, 700), (0x3102, 17, 250), (0x3103, 361, 1089), (0x3104, 1013, 1036)]
    assert uci_pc_counts(200, 700) == (0, 0) and uci_pc_counts(17, 250) == (3, 1)
    assert [uci_layout(a, e).blocks for _, a, e in jobs] == [1, 1, 2, 2]
    packets = []
    for tag, a, e in jobs:
        uci = UciJob(tag, random_payload(rng, a), e=e)
        uci.payload_addr = address_field(env, env.place(uci.pack_payload()))
        result_addr = env.result_slot(0)
        uci.result_addr = address_field(env, result_addr)
        raw = uci.pack(junk(env))
        expected, bits = J.uci_job(raw, uci.pack_payload())
        assert expected.status == J.JOB_OK, f"the model rejects UCI A={a} E={e}"
        board.add(result_addr, expected, f"UCI A={a} E={e}")
        packets.append((f"UCI A={a} E={e} N={expected.n}", J.uci_beats(bits)))
        await env.post(1, raw)

    await run_and_check(env, board, 0, len(jobs))

    # UCI packets bit by bit
    for _ in range(1000):
        if len(env.uci_frames) >= len(jobs):
            break
        await ClockCycles(dut.clk, 8)
    assert len(env.uci_frames) == len(jobs), f"{len(env.uci_frames)} UCI packets, expected {len(jobs)}"
    for frame, (label, words) in zip(env.uci_frames, packets):
        check_uci_frame(frame, words, label)
    env.finish()
    cocotb.log.info(f"design matched the model on {', '.join(label for label, _ in packets)} after {env.cycle} cycles")


# RUNNER


def test_gls_top_rtl():
    """The tests on kal_top from RTL, in the model the top-level tests use, so a failure with netlists in place points
    at a netlist."""
    kal_sim.run("top", TOP, "test_gls_top", filelists=[TOP], seed=SEED)


def test_gls_top():
    """The tests on the flat netlist of the whole block."""
    if not NETLIST.exists():
        pytest.fail(f"{NETLIST} is missing, run make gls-netlist first")
    build_dir = Path(os.environ.get("KAL_GLS_BUILD", REPO / "build" / "gls" / "sim"))
    run_netlist(TOP, "test_gls_top", [CONTROL_FILE, *kal_sim.MACRO_MODELS, NETLIST], build_dir, "kal_top netlist",
                jobs=BUILD_JOBS, build_args=["-Wno-lint", "-Wno-style"])


def test_gls_top_units():
    """The tests on kal_top from RTL with the units of KAL_GLS_UNITS replaced by their flat unit netlists."""
    units = os.environ.get("KAL_GLS_UNITS", "").split()
    if not units:
        pytest.fail("KAL_GLS_UNITS names no unit")
    check_parameters(units)
    netlist_dir = Path(os.environ.get("KAL_GLS_NETLIST_DIR", REPO / "build" / "gls"))
    build_dir = Path(os.environ.get("KAL_GLS_BUILD", REPO / "build" / "gls" / ("top_" + "-".join(units))))
    # Lint stays on for the RTL and the unit boundaries, so a width mismatch at a netlist port fails the build. A
    # netlist has no parameters left, so the parent's overrides are let through once check_parameters has found them
    # equal to the netlist's values.
    sources = [LINT_WAIVERS, CONTROL_FILE, *kal_sim.MACRO_MODELS, *rtl_with_netlists(TOP, units, netlist_dir)]
    run_netlist(TOP, "test_gls_top", sources, build_dir, f"kal_top with netlists of {' '.join(units)}",
                jobs=BUILD_JOBS, build_args=["-Wno-style", "-Wno-PINNOTFOUND"])
