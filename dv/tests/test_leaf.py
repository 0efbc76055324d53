import random

import numpy as np

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge

import kal_sim

L_MAX = 8
LEAF_BITS = 4
PATTERNS = 16
PM_W = 12
PM_MAX = 4095
MAG_MAX = 127
LEAF_LATENCY = 1

G2 = np.array([[1, 0], [1, 1]], dtype=np.int64)
G4 = np.kron(G2, G2)


# REFERENCE LEAF


def pattern_bits(pattern):
    """u_0..u_3 of a pattern index, u_0 being the most significant bit."""
    return np.array([(pattern >> (LEAF_BITS - 1 - i)) & 1 for i in range(LEAF_BITS)], dtype=np.int64)


def reference_leaf(llr, pm, active, frozen_bits):
    """Extension metric and validity per path and pattern, llr[l][i] = (sign, mag)."""
    metric = []
    valid = []
    for l in range(L_MAX):
        row_metric = []
        row_valid = []
        for p in range(PATTERNS):
            u = pattern_bits(p)
            x = u @ G4 % 2
            penalty = sum(mag for (sign, mag), bit in zip(llr[l], x) if sign != bit)
            row_metric.append(min(PM_MAX, pm[l] + penalty))
            row_valid.append(bool(active[l]) and not any(u[i] and frozen_bits >> i & 1 for i in range(LEAF_BITS)))
        metric.append(row_metric)
        valid.append(row_valid)
    return metric, valid


# STIMULUS


def random_inputs(rng):
    style = rng.choice(["random", "strong", "weak", "saturating"])
    llr = []
    for _ in range(L_MAX):
        path = []
        for _ in range(LEAF_BITS):
            if style == "strong":
                mag = rng.choice([MAG_MAX, MAG_MAX - 1, rng.randrange(MAG_MAX + 1)])
            elif style == "weak":
                mag = rng.choice([0, 1, 2])
            else:
                mag = rng.randrange(MAG_MAX + 1)
            path.append((rng.randrange(2), mag))
        llr.append(path)
    if style == "saturating":
        pm = [rng.choice([PM_MAX, PM_MAX - rng.randrange(4 * MAG_MAX + 1)]) for _ in range(L_MAX)]
    else:
        pm = [rng.choice([0, rng.randrange(256), rng.randrange(PM_MAX + 1)]) for _ in range(L_MAX)]
    active = [rng.random() < 0.8 for _ in range(L_MAX)]
    return llr, pm, active, rng.randrange(16)


def directed_inputs():
    cases = []
    strong_ones = [[(1, MAG_MAX)] * LEAF_BITS for _ in range(L_MAX)]
    cases.append(("largest metric on a saturated path", (strong_ones, [PM_MAX] * L_MAX, [True] * L_MAX, 0)))
    # Pattern 0 of these paths costs 4 * 127 = 508, landing on 4095 and 4096.
    cases.append(("saturation boundary", (strong_ones, [3587, 3588] * 4, [True] * L_MAX, 0)))
    minus_zero = [[(1, 0)] * LEAF_BITS for _ in range(L_MAX)]
    cases.append(("negative zero costs nothing", (minus_zero, list(range(L_MAX)), [True] * L_MAX, 0)))
    mixed = [[(l >> i & 1, 10 * (i + 1) + l) for i in range(LEAF_BITS)] for l in range(L_MAX)]
    cases.append(("all bits frozen", (mixed, [0] * L_MAX, [True] * L_MAX, 15)))
    cases.append(("no path active", (mixed, [0] * L_MAX, [False] * L_MAX, 0)))
    for frozen in (1, 2, 4, 8, 3, 12):
        cases.append((f"frozen mask {frozen:04b}", (mixed, [7] * L_MAX, [l % 3 != 1 for l in range(L_MAX)], frozen)))
    return cases


# BENCH


class LeafBench:
    def __init__(self, dut):
        self.dut = dut
        self.sent = []
        self.received = []
        self.cycle = 0

    def drive(self, inputs):
        dut = self.dut
        if inputs is None:
            dut.i_valid.value = 0
            return
        llr, pm, active, frozen_bits = inputs
        llr_word = 0
        pm_word = 0
        active_word = 0
        for l in range(L_MAX):
            for i in range(LEAF_BITS):
                sign, mag = llr[l][i]
                llr_word |= (sign << 7 | mag) << (8 * (l * LEAF_BITS + i))
            pm_word |= pm[l] << (PM_W * l)
            active_word |= int(active[l]) << l
        dut.i_valid.value = 1
        dut.i_llr.value = llr_word
        dut.i_pm.value = pm_word
        dut.i_active.value = active_word
        dut.i_frozen_bits.value = frozen_bits
        self.sent.append((self.cycle, reference_leaf(*inputs)))

    def sample(self):
        dut = self.dut
        if not int(dut.o_valid.value):
            return
        metric_word = int(dut.o_ext_metric.value)
        valid_word = int(dut.o_ext_valid.value)
        metric = [[metric_word >> (PM_W * (l * PATTERNS + p)) & PM_MAX for p in range(PATTERNS)] for l in range(L_MAX)]
        valid = [[bool(valid_word >> (l * PATTERNS + p) & 1) for p in range(PATTERNS)] for l in range(L_MAX)]
        self.received.append((self.cycle, (metric, valid)))

    async def step(self, inputs=None):
        await FallingEdge(self.dut.clk)
        self.sample()
        self.drive(inputs)
        self.cycle += 1

    def check(self):
        assert len(self.received) == len(self.sent), f"{len(self.received)} results for {len(self.sent)} leaves"
        for (cycle, result), (sent_cycle, reference) in zip(self.received, self.sent):
            assert cycle == sent_cycle + LEAF_LATENCY, f"result in cycle {cycle} for a leaf of cycle {sent_cycle}"
            for l in range(L_MAX):
                for p in range(PATTERNS):
                    got = (result[0][l][p], result[1][l][p])
                    want = (reference[0][l][p], reference[1][l][p])
                    assert got == want, f"cycle {cycle}, path {l}, pattern {p}: got {got}, expected {want}"
        count = len(self.sent)
        self.sent.clear()
        self.received.clear()
        return count


async def start(dut):
    cocotb.start_soon(Clock(dut.clk, 10, unit="ns").start(start_high=False))
    dut.rst_n.value = 0
    dut.i_valid.value = 0
    bench = LeafBench(dut)
    for _ in range(3):
        await bench.step()
    dut.rst_n.value = 1
    return bench


# TESTS


@cocotb.test()
async def directed_cases(dut):
    bench = await start(dut)
    for name, inputs in directed_inputs():
        await bench.step(inputs)
        await bench.step()
        try:
            bench.check()
        except AssertionError as error:
            raise AssertionError(f"{name}: {error}") from None


@cocotb.test()
async def random_back_to_back(dut):
    bench = await start(dut)
    rng = random.Random(0x1EAF)
    for _ in range(400):
        await bench.step(random_inputs(rng) if rng.random() < 0.8 else None)
    await bench.step()
    await bench.step()
    assert bench.check() > 250


# RUNNER


def test_leaf():
    kal_sim.run("kal_leaf", "kal_leaf", "test_leaf", filelists=("kal_leaf",))
