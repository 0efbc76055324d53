import random

import pytest

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer

import kal_sim
from test_core_smoke import CORE_NOCRC, CORE_PBCH, CORE_PDCCH, pack_att, unpack_result
from test_cons import construct, leaf_classes

LOG2_N = 5
N = 1 << LOG2_N
K_MAX_DL = 164
K_W = 8
LEAVES_MAX = 128
N_MAX = 1024
GATE_OPEN = (1 << 20) - 1
ATT_HIT, ATT_NO_HIT, ATT_EARLY_STOP, ATT_GATED, ATT_ABORTED, ATT_WATCHDOG = 0, 2, 3, 4, 9, 10

# Design figures at N = 32: the watchdog bound and the longest attempt, every leaf non-frozen
WATCHDOG_N32 = 142
LONGEST_N32 = 62
ABORT_CYCLES = 2


def pack_tables(frozen, order):
    frozen_word = sum(1 << i for i in range(N_MAX) if i >= N or frozen[i])
    classes = sum(c << (2 * q) for q, c in enumerate(leaf_classes(frozen)))
    crc = sum(v << (K_W * j) for j, v in enumerate(order + list(range(len(order), K_MAX_DL))))
    return (((frozen_word << N_MAX) << (2 * LEAVES_MAX) | classes) << (K_MAX_DL * K_W)) | crc


def random_code(rng):
    """A frozen mask at N = 32 from the construction, or a random one, with its K and a CRC chain order."""
    draw = rng.random()
    if draw < 0.15:
        frozen = [0] * N
    elif draw < 0.5:
        k = rng.randint(1, N)
        info = set(rng.sample(range(N), k))
        frozen = [0 if i in info else 1 for i in range(N)]
    else:
        frozen = None
        while frozen is None:
            k = rng.randint(1, N)
            result = construct(k, rng.randint(k, 3 * N), N, 0, 0)
            frozen = result[0] if result else None
    k = N - sum(frozen)
    return frozen, k, rng.sample(range(k), k)


def random_att(rng, k):
    mode = rng.choice([CORE_PDCCH, CORE_PBCH, CORE_NOCRC])
    a = k if mode == CORE_NOCRC else rng.randint(0, k)
    gate = GATE_OPEN if rng.random() < 0.6 else rng.randrange(0, 2000)
    rntis = [rng.randrange(1 << 16) for _ in range(rng.randint(1, 8))]
    return pack_att(mode, LOG2_N, a, k, rng.choice([1, 2]), rntis, gate, rng.randrange(1 << 12))


def random_llrs(rng):
    return sum(rng.randrange(256) << (8 * i) for i in range(64))


async def reset(dut):
    dut.rst_n.value = 0
    for name in ("i_start", "i_att", "i_tables", "i_chan_lo", "i_chan_hi", "i_abort"):
        getattr(dut, name).value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    for _ in range(3):
        await FallingEdge(dut.clk)
    dut.rst_n.value = 1


async def run_attempts(dut, rng, count, start_on_done):
    """Random attempts with aborts and resets, each checked against the cycle bounds of the design.

    With start_on_done, every start falls in the cycle of the previous o_done, and every tenth attempt also aborts
    in that cycle. Otherwise a start follows o_done by one to three cycles, as kal_srch starts the core. An abort
    that does not fall in the cycle of the attempt's own end must end it as ABORTED.
    """
    statuses = {}
    longest = 0
    for index in range(count):
        frozen, k, order = random_code(rng)
        dut.i_tables.value = pack_tables(frozen, order)
        dut.i_att.value = random_att(rng, k)
        dut.i_start.value = 1
        abort_at = rng.randint(0, 70) if rng.random() < 0.2 else None
        if start_on_done and index % 10 == 5:
            abort_at = 0
        reset_at = rng.randint(1, 60) if rng.random() < 0.03 else None
        abort_seen = None
        cycles = 0
        result = None
        while result is None:
            dut.i_chan_lo.value = random_llrs(rng)
            dut.i_chan_hi.value = random_llrs(rng)
            abort = int(abort_at is not None and abort_at <= cycles <= abort_at + rng.randint(0, 2))
            dut.i_abort.value = abort
            if abort and abort_seen is None:
                abort_seen = cycles
            await FallingEdge(dut.clk)
            dut.i_start.value = 0
            cycles += 1
            if cycles == reset_at:
                dut.rst_n.value = 0
                await FallingEdge(dut.clk)
                dut.rst_n.value = 1
                assert int(dut.idle.value) == 1, "core busy after reset"
                result = "reset"
            elif int(dut.done.value):
                result = unpack_result(int(dut.result.value))
            assert cycles <= WATCHDOG_N32 + 1, f"attempt {index}: no end within the watchdog bound"
        dut.i_abort.value = 0
        if result == "reset":
            statuses["reset"] = statuses.get("reset", 0) + 1
            continue
        status = result["status"]
        statuses[status] = statuses.get(status, 0) + 1
        longest = max(longest, cycles)
        assert status != ATT_WATCHDOG, f"attempt {index}: watchdog"
        assert result["cycles"] == cycles, f"attempt {index}: cycles {result['cycles']} != {cycles}"
        assert cycles <= LONGEST_N32, f"attempt {index}: {cycles} cycles"
        if abort_seen is not None:
            assert cycles - abort_seen <= ABORT_CYCLES, f"attempt {index}: abort took {cycles - abort_seen} cycles"
            if cycles - abort_seen == ABORT_CYCLES:
                assert status == ATT_ABORTED, f"attempt {index}: status {status} after an abort"
        if not start_on_done:
            for _ in range(rng.randint(1, 3)):
                await FallingEdge(dut.clk)
    dut._log.info(f"statuses {statuses}, longest attempt {longest} cycles")
    return statuses


@cocotb.test()
async def random_attempts_end_in_bound(dut):
    """Random codes, channels, aborts and resets: every attempt ends within the design's cycle bounds."""
    await reset(dut)
    statuses = await run_attempts(dut, random.Random(0xB0D), 400, start_on_done=False)
    for status in (ATT_HIT, ATT_NO_HIT, ATT_EARLY_STOP, ATT_GATED, ATT_ABORTED, "reset"):
        assert statuses.get(status, 0) > 0, f"no attempt ended with status {status}: {statuses}"


@cocotb.test()
async def start_in_done_cycle(dut):
    """A start in the cycle of o_done, where o_idle is already high, is accepted and ends within the bounds."""
    await reset(dut)
    statuses = await run_attempts(dut, random.Random(0xD0E), 100, start_on_done=True)
    assert sum(statuses.values()) == 100


# RUNNER


@pytest.mark.parametrize("case", ["random_attempts_end_in_bound", "start_in_done_cycle"])
def test_core_bound(case):
    kal_sim.run("kal_core_formal", "kal_core_formal", "test_core_bound", filelists=("kal_core",),
                sources=(kal_sim.REPO / "dv" / "formal" / "kal_core_formal.sv",), test_filter=f"{case}$")
