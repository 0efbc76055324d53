import os
import random

import numpy as np
import pytest

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge

import kal_sim
from kal_model.encoder import encode_uci
from test_enc import (E_MAX, LOG_N_MAX, N_MAX_LOG2, OUT_WORD_BITS, Bench, block_sizes, code_length, random_payload,
                      rm_class, two_blocks)

# CASES


def smallest_e(a):
    """Smallest legal E, with the block count that E gives."""
    if a >= 1013:
        return 2 * block_sizes(a, E_MAX)[0]
    return a + (6 + 3 if a <= 19 else 11)


def fits(a, e, n):
    return code_length(a, e, n) <= 1 << LOG_N_MAX


def valid_two_block_case(a, e, n):
    """Two-block UCI job that passes the job checks, n = 0 for the N selection rule."""
    if not 12 <= a <= 1706 or not two_blocks(a, e):
        return False
    k, _ = block_sizes(a, e)
    if not 2 * k <= e <= E_MAX:
        return False
    if n and not (32 <= n <= 1024 and n >= k):
        return False
    return fits(a, e, n)


# A around the segmentation edges, with E on both sides of 1,088 and at its ends
BOUNDARY_CASES = [(a, e, 0) for a in (360, 361) for e in (1087, 1088, 1089, 1090)]
BOUNDARY_CASES += [(a, e, 0) for a in (1012, 1013) for e in (smallest_e(a), E_MAX)]
BOUNDARY_CASES += [(1706, E_MAX, 0), (1706, smallest_e(1706), 0), (361, 1091, 0)]

# (A, E, N field, rate matching of each block)
MATCHING_CASES = [
    (400, 1300, 0, "puncturing"),
    (400, 1100, 1024, "puncturing"),
    (1013, 1036, 0, "shortening"),
    (800, 1200, 1024, "shortening"),
    (1706, 1729, 1024, "shortening"),
    (400, 1100, 512, "repetition"),
    (800, 1201, 512, "repetition"),
    (360, 1088, 256, "repetition"),
    (361, 1091, 0, "repetition"),
    (1012, E_MAX, 0, "repetition"),
    (501, 2003, 0, "puncturing"),
]


def random_two_block_case(rng):
    while True:
        a = rng.choice([rng.randint(360, 1012), rng.randint(1013, 1706), rng.randint(360, 1706)])
        k, _ = block_sizes(a, E_MAX)
        low = max(2 * k, 1088 if a < 1013 else 0)
        style = rng.choice(["tight", "mid", "long"])
        if style == "tight":
            e = low + rng.randint(0, 40)
        elif style == "mid":
            e = rng.randint(low, min(E_MAX, 6 * k))
        else:
            e = rng.randint(low, E_MAX)
        n = 1 << rng.randint(8, 10) if rng.random() < 0.3 else 0
        if valid_two_block_case(a, e, n):
            return a, e, n


# HARNESS


async def check_blocks_packet(bench, a, e, n, payload, label=""):
    """The model's code must be the one the job was launched with, and the packet must match the model's bits."""
    label = label or f"A={a} E={e} N={n}"
    code, _ = encode_uci(np.array(payload), e, n or None)
    k, _ = block_sizes(a, e)
    assert (code.n, code.k) == (code_length(a, e, n), k), \
        f"{label}: model code N={code.n} K={code.k}, launched N={code_length(a, e, n)} K={k}"
    await bench.check_packet(a, e, n, payload, label)


async def abort_now(bench):
    dut = bench.dut
    dut.i_uci_abort.value = 1
    await FallingEdge(dut.clk)
    dut.i_uci_abort.value = 0


# TESTS


@cocotb.test()
async def boundary_sizes(dut):
    """A = 360 and 361 around E = 1,088, A = 1,012 and 1,013 at the smallest E and at 8,192, and A = 1,706."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(0.7)
    rng = random.Random(21)
    ran = 0
    for a, e, n in BOUNDARY_CASES:
        if not fits(a, e, n):
            continue
        payload = random_payload(rng, a)
        cycles = await bench.run_job(a, e, n, payload)
        await check_blocks_packet(bench, a, e, n, payload)
        k, e_block = block_sizes(a, e)
        dut._log.info("A=%d E=%d C=%d K=%d E_r=%d N=%d %s: %d cycles to buffered", a, e, 1 + two_blocks(a, e), k,
                      e_block, code_length(a, e, n), rm_class(a, e, code_length(a, e, n)), cycles)
        ran += 1
    assert ran == sum(fits(*case) for case in BOUNDARY_CASES) and ran >= 6
    assert bench.beats_in_reset == 0


@cocotb.test()
async def rate_matching_classes(dut):
    """Blocks that are punctured, shortened and repeated, with the N rule and with an explicit N."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(0.8)
    rng = random.Random(22)
    classes = set()
    explicit = 0
    for a, e, n, mode in MATCHING_CASES:
        assert valid_two_block_case(a, e, n) or not fits(a, e, n), f"A={a} E={e} N={n} is not a two-block job"
        assert rm_class(a, e, code_length(a, e, n)) == mode, f"A={a} E={e} N={n} is not {mode}"
        if not fits(a, e, n):
            continue
        payload = random_payload(rng, a)
        await bench.run_job(a, e, n, payload)
        await check_blocks_packet(bench, a, e, n, payload)
        classes.add(mode)
        explicit += n != 0
    # Below N = 1,024 every two-block code is repeated, because E_r is at least 544 there.
    assert classes == ({"repetition", "puncturing", "shortening"} if LOG_N_MAX == N_MAX_LOG2 else {"repetition"})
    assert explicit >= 2


@cocotb.test()
async def random_two_block_jobs(dut):
    """Random two-block sizes, odd and even A and E, under random backpressure."""
    bench = Bench(dut)
    await bench.start()
    rng = random.Random(23)
    count = int(os.environ.get("ENC_RANDOM_BLOCK_JOBS", "40"))
    parities = set()
    for index in range(count):
        bench.backpressure(rng.choice([1.0, 0.9, 0.5]))
        a, e, n = random_two_block_case(rng)
        payload = random_payload(rng, a)
        await bench.run_job(a, e, n, payload)
        await check_blocks_packet(bench, a, e, n, payload, f"job {index} A={a} E={e} N={n}")
        parities.add((a % 2, e % 2))
    assert bench.done_count == count
    assert parities == {(0, 0), (0, 1), (1, 0), (1, 1)}


@cocotb.test()
async def abort_in_block_one(dut):
    """i_uci_abort while block 1 is under way: no o_uci_done and no beat, and the next job is correct."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(1.0)
    rng = random.Random(24)
    jobs = [(1013, 4000, 0, 0), (1013, 4000, 0, 20), (361, 1089, 0, 1), (361, 1089, 0, 30), (1706, 8192, 0, 200),
            (1706, 8192, 0, 320), (1706, 8192, 0, 500), (800, 2001, 512, 5)]
    aborted = 0
    for a, e, n, delay in jobs:
        if not fits(a, e, n):
            continue
        payload = random_payload(rng, a)
        await bench.wait_idle()
        await bench.write_payload(payload)
        done_before = bench.done_count
        await bench.launch(a, e, n)
        for _ in range(3000):
            if dut.o_second_block.value:
                break
            await FallingEdge(dut.clk)
        assert dut.o_second_block.value, f"A={a} E={e}: block 1 never started"
        await ClockCycles(dut.clk, delay)
        await FallingEdge(dut.clk)
        assert dut.o_second_block.value and not dut.o_uci_done.value and bench.done_count == done_before, \
            f"A={a} E={e}: the job ended within {delay} cycles of block 1"
        await abort_now(bench)
        await ClockCycles(dut.clk, 1500)
        assert bench.done_count == done_before and bench.sink.empty() and not bench.sink.active
        assert dut.o_uci_idle.value
        aborted += 1

        for a, e, n in ((1013, 1036, 0), (361, 1091, 0), (200, 700, 0)):
            if not fits(a, e, n):
                continue
            payload = random_payload(rng, a)
            await bench.run_job(a, e, n, payload)
            await check_blocks_packet(bench, a, e, n, payload, f"A={a} E={e} after an abort in block 1 at {delay}")
    assert aborted >= 4


@cocotb.test()
async def stall_at_block_boundary(dut):
    """tready held low and toggled on the beats around the one that holds f_(E_r), the first bit of block 1."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(1.0)
    rng = random.Random(25)
    for a, e, n in ((361, 1091, 0), (1013, 2048, 0), (1706, 8191, 0), (400, 1100, 512), (1013, 1036, 0)):
        if not fits(a, e, n):
            continue
        _, e_block = block_sizes(a, e)
        boundary = e_block // OUT_WORD_BITS
        payload = random_payload(rng, a)
        await bench.run_job(a, e, n, payload)
        checker = cocotb.start_soon(check_blocks_packet(bench, a, e, n, payload, f"A={a} E={e} stalled at beat "
                                                                                 f"{boundary}"))
        beats = 0
        stalls = 0
        held = False
        while beats < boundary + 3:
            await RisingEdge(dut.clk)
            if dut.m_axis_uci_tvalid.value and dut.m_axis_uci_tready.value:
                beats += 1
            stalls += bool(dut.m_axis_uci_tvalid.value and not dut.m_axis_uci_tready.value)
            if beats == boundary and not held:
                bench.sink.pause = True
                for _ in range(40):
                    await RisingEdge(dut.clk)
                    stalls += bool(dut.m_axis_uci_tvalid.value and not dut.m_axis_uci_tready.value)
                held = True
            bench.sink.pause = boundary - 2 <= beats <= boundary + 2 and rng.random() < 0.6
        bench.sink.pause = False
        await checker
        assert held and stalls >= 40


@cocotb.test()
async def back_to_back_blocks(dut):
    """Two-block jobs and one-block jobs back to back, each started in the first cycle o_uci_idle is high."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(0.8)
    rng = random.Random(26)
    jobs = [(1013, 1036, 0), (361, 1091, 0), (1706, 8192, 0), (360, 1087, 0), (360, 1088, 0), (1012, 8192, 0),
            (20, 8192, 0), (800, 1201, 512), (1012, 1023, 0), (1705, 4000, 0)]
    jobs = [job for job in jobs if fits(*job)]
    pending = []
    received = []

    async def collect():
        for _ in jobs:
            while not pending:
                await RisingEdge(dut.clk)
            a, e, n, payload = pending.pop(0)
            await check_blocks_packet(bench, a, e, n, payload)
            received.append(a)

    collector = cocotb.start_soon(collect())
    for a, e, n in jobs:
        payload = random_payload(rng, a)
        await bench.wait_idle()
        await bench.write_payload(payload)
        pending.append((a, e, n, payload))
        await bench.launch(a, e, n)
        await bench.wait_done()
    await bench.wait_idle()
    await ClockCycles(dut.clk, 4)
    await collector
    assert len(received) == len(jobs)


@cocotb.test()
async def throughput_blocks(dut):
    """Cycles from i_uci_start to o_uci_done without backpressure, and a drain of one beat per cycle."""
    bench = Bench(dut)
    await bench.start()
    bench.backpressure(1.0)
    rng = random.Random(27)
    for a, e, n in ((1706, 8192, 0), (1013, 8192, 0), (1013, 4096, 0), (1706, 1728, 0), (1013, 1036, 0),
                    (360, 1088, 0), (361, 2000, 0)):
        if not fits(a, e, n):
            continue
        payload = random_payload(rng, a)
        await bench.wait_idle()
        await bench.write_payload(payload)
        await bench.launch(a, e, n)
        cycles = await bench.wait_done()
        drain = 0
        while not dut.o_uci_idle.value:
            await FallingEdge(dut.clk)
            drain += 1
            assert drain <= 20_000, f"A={a} E={e}: o_uci_idle low {drain} cycles after the packet buffered"
        await check_blocks_packet(bench, a, e, n, payload)
        beats = -(-e // OUT_WORD_BITS)
        dut._log.info("A=%d E=%d N=%d: buffered after %d cycles (%.1f coded bits per cycle), %d beats drained in %d "
                      "cycles", a, e, code_length(a, e, n), cycles, e / cycles, beats, drain)
        assert drain <= beats + 4, "the drain does not run at one beat per cycle"
        if e == E_MAX:
            assert e / cycles >= 8, f"A={a} E={e}: {e / cycles:.1f} coded bits per cycle"


# RUNNER


@pytest.mark.parametrize("log_n_max", [N_MAX_LOG2, 9])
def test_enc_blocks(log_n_max):
    """The reduced build runs the jobs whose code fits it."""
    full = log_n_max == N_MAX_LOG2
    kal_sim.run("kal_enc_tb" if full else f"kal_enc_tb_n{log_n_max}", "kal_enc_tb", "test_enc_blocks",
                filelists=("kal_cons", "kal_enc"),
                sources=(kal_sim.REPO / "dv" / "tb" / "kal_enc_tb.sv",),
                parameters={"LOG_N_MAX": log_n_max},
                test_filter=None if full else "boundary_sizes|rate_matching_classes|random_two_block_jobs",
                extra_env={"ENC_LOG_N_MAX": str(log_n_max)})
