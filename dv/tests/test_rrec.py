import os
import random
from types import SimpleNamespace

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge

import kal_sim
from kal_model.construction import RM_PUNCTURE, RM_REPEAT, RM_SHORTEN, select_rm_mode, subblock_pattern
from kal_model.frontend import descramble, gold_sequence, pbch_offset, pdcch_c_init, rate_recover

CLOCK_NS = 10
LANES = 64
LLRS_PER_BEAT = 8
NMAG_MAX = 31
PBCH_E = 864
DONE_TIMEOUT = 400
LOG_N_MAX = int(os.environ.get("RREC_LOG_N_MAX", 9))


# REFERENCE


def expected_attempt(attempt):
    """Channel LLRs d and the nonzero count from the model's descrambling and rate recovery."""
    n = 1 << attempt["log2_n"]
    sequence = gold_sequence(attempt["c_init"], attempt["e"], 864 * attempt["v"])
    received = descramble(np.asarray(attempt["llr"], dtype=np.int64), sequence)
    code = SimpleNamespace(n=n, e=attempt["e"], rm_mode=attempt["rm"], pattern=subblock_pattern(n))
    d, nz = rate_recover(received, code)
    return [int(x) for x in d], int(nz)


def llr_byte(value):
    return (0x80 | -value) if value < 0 else value


def nllr_word(values):
    word = 0
    for lane, value in enumerate(values):
        field = (0x20 | -value) if value < 0 else value
        word |= field << (6 * lane)
    return word


# STIMULUS


def random_llrs(rng, e, style):
    if style == "full":
        return [rng.choice([-NMAG_MAX, NMAG_MAX]) for _ in range(e)]
    if style == "sparse":
        return [rng.randint(-NMAG_MAX, NMAG_MAX) if rng.random() < 0.05 else 0 for _ in range(e)]
    return [rng.randint(-NMAG_MAX, NMAG_MAX) for _ in range(e)]


def make_attempt(rng, e, k, log2_n, style="random", pbch=False):
    if pbch:
        v = rng.randrange(8)
        c_init = rng.randrange(1008)
    else:
        v = 0
        c_init = pdcch_c_init(rng.randrange(1 << 16), rng.randrange(1 << 16))
    return {
        "e": e,
        "k": k,
        "log2_n": log2_n,
        "rm": select_rm_mode(e, k, 1 << log2_n),
        "c_init": c_init,
        "v": v,
        "llr": random_llrs(rng, e, style),
    }


# BENCH


class Bench:
    def __init__(self, dut):
        self.dut = dut
        self.idle_inputs()

    def idle_inputs(self):
        dut = self.dut
        dut.i_start.value = 0
        dut.i_c_init.value = 0
        dut.i_gold_offset.value = 0
        dut.i_e.value = 0
        dut.i_k.value = 0
        dut.i_log2_n.value = 5
        dut.i_rm_mode.value = 0
        dut.i_abort.value = 0
        dut.i_llr_valid.value = 0
        dut.i_llr.value = 0
        dut.i_swap.value = 0
        dut.i_chan_rd.value = 0
        dut.i_chan_blk_lo.value = 0
        dut.i_chan_blk_hi.value = 0

    async def reset(self, cycles=3):
        self.dut.rst_n.value = 0
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.dut.rst_n.value = 1

    async def start(self, attempt):
        dut = self.dut
        assert dut.o_idle.value == 1, "rate recovery not idle at start"
        dut.i_start.value = 1
        dut.i_c_init.value = attempt["c_init"]
        dut.i_gold_offset.value = attempt["v"]
        dut.i_e.value = attempt["e"]
        dut.i_k.value = attempt["k"]
        dut.i_log2_n.value = attempt["log2_n"]
        dut.i_rm_mode.value = attempt["rm"]
        await FallingEdge(dut.clk)
        dut.i_start.value = 0

    async def stream(self, attempt, rng, gap=0.0, stop_after=None):
        dut = self.dut
        llr = attempt["llr"] + [0] * (-len(attempt["llr"]) % LLRS_PER_BEAT)
        beats = len(llr) // LLRS_PER_BEAT
        for beat in range(beats if stop_after is None else stop_after):
            while rng.random() < gap:
                dut.i_llr_valid.value = 0
                await FallingEdge(dut.clk)
            dut.i_llr_valid.value = 1
            dut.i_llr.value = nllr_word(llr[LLRS_PER_BEAT * beat:LLRS_PER_BEAT * (beat + 1)])
            await FallingEdge(dut.clk)
            assert dut.o_idle.value == 0, "idle while an attempt takes its LLRs"
        dut.i_llr_valid.value = 0

    async def wait_done(self):
        for _ in range(DONE_TIMEOUT):
            if self.dut.o_done.value == 1:
                nz = int(self.dut.o_nz.value)
                erased = int(self.dut.o_erased.value)
                await FallingEdge(self.dut.clk)
                assert self.dut.o_idle.value == 1, "not idle the cycle after done"
                return nz, erased
            assert self.dut.o_idle.value == 0, "idle before the attempt is done"
            await FallingEdge(self.dut.clk)
        raise AssertionError("no done pulse")

    async def swap(self):
        self.dut.i_swap.value = 1
        await FallingEdge(self.dut.clk)
        self.dut.i_swap.value = 0

    async def read_channel(self, n):
        """Channel LLR bytes of the active buffer, two blocks per read as the core reads them."""
        dut = self.dut
        blocks = max(1, n // LANES)
        got = {}
        pairs = [(b, (b + blocks // 2) % blocks) for b in range(blocks)]
        for lo, hi in pairs:
            dut.i_chan_rd.value = 1
            dut.i_chan_blk_lo.value = lo
            dut.i_chan_blk_hi.value = hi
            await FallingEdge(dut.clk)
            dut.i_chan_rd.value = 0
            await FallingEdge(dut.clk)
            lo_word = int(dut.o_chan_lo.value)
            hi_word = int(dut.o_chan_hi.value)
            for lane in range(LANES):
                got[LANES * lo + lane] = (lo_word >> (8 * lane)) & 0xFF
                got.setdefault(LANES * hi + lane, (hi_word >> (8 * lane)) & 0xFF)
                assert got[LANES * hi + lane] == (hi_word >> (8 * lane)) & 0xFF, "low and high ports disagree"
        return [got[i] for i in range(n)]

    def check_channel(self, got, expected, label):
        wrong = [(i, got[i], llr_byte(expected[i])) for i in range(len(expected)) if got[i] != llr_byte(expected[i])]
        assert not wrong, f"{label}: {len(wrong)} channel LLRs differ, first (index, got, expected) {wrong[:4]}"

    async def run_attempt(self, attempt, rng, gap=0.0):
        await self.start(attempt)
        await self.stream(attempt, rng, gap)
        nz, erased = await self.wait_done()
        expected, expected_nz = expected_attempt(attempt)
        label = f"E={attempt['e']} K={attempt['k']} N={1 << attempt['log2_n']} rm={attempt['rm']}"
        assert nz == expected_nz, f"{label}: NZ {nz}, expected {expected_nz}"
        assert erased == int(expected_nz < attempt["k"]), f"{label}: ERASED {erased} with NZ {nz}"
        await self.swap()
        self.check_channel(await self.read_channel(1 << attempt["log2_n"]), expected, label)
        return expected


async def setup(dut):
    cocotb.start_soon(Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=False))
    bench = Bench(dut)
    await bench.reset()
    return bench


# TESTS


@cocotb.test()
async def repetition_combining(dut):
    bench = await setup(dut)
    rng = random.Random(11)
    cases = [(1728, 40, 5, "full"), (1728, 100, 9, "full"), (1000, 64, 7, "random"), (517, 30, 9, "random"),
             (64, 25, 5, "random"), (200, 25, 6, "full")]
    for e, k, log2_n, style in cases:
        if log2_n > LOG_N_MAX:
            continue
        attempt = make_attempt(rng, e, k, log2_n, style)
        assert attempt["rm"] == RM_REPEAT
        await bench.run_attempt(attempt, rng)


@cocotb.test()
async def puncturing(dut):
    bench = await setup(dut)
    rng = random.Random(12)
    for e, k, log2_n in [(203, 80, 8), (200, 80, 8), (450, 160, 9), (100, 40, 7), (60, 25, 6), (31, 12, 5)]:
        if log2_n > LOG_N_MAX:
            continue
        attempt = make_attempt(rng, e, k, log2_n)
        assert attempt["rm"] == RM_PUNCTURE
        await bench.run_attempt(attempt, rng)


@cocotb.test()
async def shortening(dut):
    bench = await setup(dut)
    rng = random.Random(13)
    for e, k, log2_n in [(100, 60, 7), (300, 164, 9), (50, 30, 6), (29, 25, 5), (250, 164, 8)]:
        if log2_n > LOG_N_MAX:
            continue
        attempt = make_attempt(rng, e, k, log2_n)
        assert attempt["rm"] == RM_SHORTEN
        await bench.run_attempt(attempt, rng)


@cocotb.test()
async def pbch_descrambling(dut):
    bench = await setup(dut)
    rng = random.Random(14)
    for _ in range(4):
        attempt = make_attempt(rng, PBCH_E, 56, 9, pbch=True)
        assert 864 * attempt["v"] == pbch_offset(attempt["v"], 8)
        await bench.run_attempt(attempt, rng, gap=0.2)


@cocotb.test()
async def random_codes(dut):
    bench = await setup(dut)
    rng = random.Random(15)
    for _ in range(30):
        log2_n = rng.randrange(5, LOG_N_MAX + 1)
        n = 1 << log2_n
        k = rng.randrange(25, min(n, 165))
        e = rng.randrange(k, min(1729, 4 * n))
        style = rng.choice(["random", "full", "sparse"])
        attempt = make_attempt(rng, e, k, log2_n, style, pbch=rng.random() < 0.2)
        await bench.run_attempt(attempt, rng, gap=rng.choice([0.0, 0.3]))


@cocotb.test()
async def nonzero_count(dut):
    bench = await setup(dut)
    rng = random.Random(16)
    seen = set()
    for e, k, log2_n, style in [(108, 60, 7, "sparse"), (108, 40, 7, "sparse"), (216, 30, 8, "sparse"),
                                (1728, 164, 9, "sparse"), (100, 60, 7, "sparse"), (864, 56, 9, "random")]:
        attempt = make_attempt(rng, e, k, log2_n, style)
        await bench.run_attempt(attempt, rng)
        seen.add(expected_attempt(attempt)[1] < k)
    zero = make_attempt(rng, 300, 100, 8)
    zero["llr"] = [0] * 300
    await bench.run_attempt(zero, rng)
    assert seen == {True, False}, "the cases must cover both outcomes of NZ < K"


@cocotb.test()
async def spare_buffer_isolation(dut):
    """The core keeps reading the active buffer while the next attempt fills the spare."""
    bench = await setup(dut)
    rng = random.Random(17)
    first = make_attempt(rng, 864, 56, 9, pbch=True)
    expected_first = await bench.run_attempt(first, rng)
    second = make_attempt(rng, 1728, 100, 9, "full")
    await bench.start(second)
    stream = cocotb.start_soon(bench.stream(second, rng, gap=0.1))
    for _ in range(3):
        bench.check_channel(await bench.read_channel(512), expected_first, "active buffer during recovery")
    await stream
    await bench.wait_done()
    bench.check_channel(await bench.read_channel(512), expected_first, "active buffer before the swap")
    await bench.swap()
    bench.check_channel(await bench.read_channel(512), expected_attempt(second)[0], "after the swap")


@cocotb.test()
async def abort_and_reset(dut):
    bench = await setup(dut)
    rng = random.Random(18)
    attempt = make_attempt(rng, 1728, 100, 9)
    await bench.start(attempt)
    await bench.stream(attempt, rng, stop_after=50)
    dut.i_abort.value = 1
    await FallingEdge(dut.clk)
    dut.i_abort.value = 0
    assert dut.o_idle.value == 1, "abort did not return to idle"
    await bench.run_attempt(make_attempt(rng, 300, 100, 8), rng)

    await bench.start(attempt)
    await bench.stream(attempt, rng, stop_after=30)
    dut.i_llr_valid.value = 1
    await bench.reset(cycles=2)
    dut.i_llr_valid.value = 0
    assert dut.o_idle.value == 1 and dut.o_done.value == 0, "reset did not return to idle"
    await bench.run_attempt(make_attempt(rng, 500, 164, 9), rng)

    # Start in the first cycle after reset
    await bench.reset()
    await bench.run_attempt(make_attempt(rng, 1200, 140, 9), rng)
    for _ in range(5):
        await RisingEdge(dut.clk)


@cocotb.test()
async def abort_during_count(dut):
    """An abort while the nonzero count runs leaves no done pulse, and the next attempt counts from zero."""
    bench = await setup(dut)
    rng = random.Random(19)
    for wait in (1, 4, 9):
        attempt = make_attempt(rng, 1728, 100, 9, "full")
        await bench.start(attempt)
        await bench.stream(attempt, rng)
        for _ in range(wait):
            assert dut.o_done.value == 0, "done before the count could end"
            await FallingEdge(dut.clk)
        dut.i_abort.value = 1
        await FallingEdge(dut.clk)
        dut.i_abort.value = 0
        assert dut.o_idle.value == 1, "abort did not return to idle"
        for _ in range(20):
            assert dut.o_done.value == 0, "done pulse after an abort"
            await FallingEdge(dut.clk)
        await bench.run_attempt(make_attempt(rng, 108, 60, 7, "sparse"), rng)


# RUNNER


def test_rrec():
    kal_sim.run("kal_rrec", "kal_rrec", "test_rrec", filelists=("kal_rrec",))


def test_rrec_reduced():
    """The layout size, LOG_N_MAX = 8, on the tests whose codes fit it."""
    kal_sim.run("kal_rrec_n256", "kal_rrec", "test_rrec", filelists=("kal_rrec",), parameters={"LOG_N_MAX": 8},
                extra_env={"RREC_LOG_N_MAX": "8"},
                test_filter="repetition_combining|puncturing|shortening|random_codes")
